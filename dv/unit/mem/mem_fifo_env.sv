// Random push and pop on one sur_fifo against a queue, with resets in mid-traffic
module mem_fifo_env #(
  parameter int WIDTH = 32,
  parameter int DEPTH = 16,
  parameter int OPERATIONS = 20000,
  parameter int RESETS = 4,
  // -1 for flops, else the regfile kind code of sur_ram_1r1w
  parameter int EXPECTED_KIND = -1
) (
  input logic clk,
  output logic done,
  output int progress,
  output int errors
);

  localparam int CW = $clog2(DEPTH + 1);
  localparam int PHASE_LENGTH = 400;

  logic rst_n_async;
  logic rst_n;
  logic push;
  logic [WIDTH-1:0] push_data;
  logic pop;
  logic [WIDTH-1:0] pop_data;
  logic empty;
  logic full;
  logic [CW-1:0] count;

  sur_rst_sync u_rst_sync (
    .clk(clk),
    .rst_n(rst_n_async),
    .rst_n_sync(rst_n)
  );

  sur_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) dut (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .push_data(push_data),
    .pop(pop),
    .pop_data(pop_data),
    .empty(empty),
    .full(full),
    .count(count)
  );

  logic [WIDTH-1:0] queue [$];
  int pushes;
  int pops;
  int full_cycles;

  task automatic fail(input string message);
    errors++;
    $error("sur_fifo %0d x %0d: %s", DEPTH, WIDTH, message);
  endtask

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    logic [31:0] chunk;
    chunk = '0;
    for (int i = 0; i < WIDTH; i++) begin
      if (i % 32 == 0)
        chunk = $urandom;
      word[i] = chunk[i % 32];
    end
    return word;
  endfunction

  // The head must be valid in every cycle in which the queue holds a word.
  task automatic check_outputs();
    if (count !== CW'(queue.size()))
      fail($sformatf("count %0d, queue holds %0d", count, queue.size()));
    if (empty !== (queue.size() == 0))
      fail($sformatf("empty %b with %0d queued", empty, queue.size()));
    if (full !== (queue.size() == DEPTH))
      fail($sformatf("full %b with %0d queued", full, queue.size()));
    if (queue.size() != 0 && pop_data !== queue[0])
      fail($sformatf("head %h, expected %h", pop_data, queue[0]));
  endtask

  task automatic cycle(input bit do_push, input bit do_pop);
    logic [WIDTH-1:0] data;
    data = random_word();
    push = do_push;
    pop = do_pop;
    push_data = data;
    @(negedge clk);
    push = 1'b0;
    pop = 1'b0;
    if (do_pop) begin
      void'(queue.pop_front());
      pops++;
    end
    if (do_push) begin
      queue.push_back(data);
      pushes++;
    end
    if (queue.size() == DEPTH)
      full_cycles++;
    check_outputs();
    progress++;
  endtask

  // Assert reset between clock edges with a push offered, then release it on
  // a falling edge. The synchronized reset must follow at once and leave two
  // rising edges later, and the FIFO must come out empty and take a push in
  // its first cycle.
  task automatic reset_pulse();
    #2;
    rst_n_async = 1'b0;
    #1;
    if (rst_n !== 1'b0)
      fail("synchronized reset did not assert at once");
    queue.delete();
    push = 1'b1;
    push_data = random_word();
    repeat (2) @(negedge clk);
    push = 1'b0;
    check_outputs();
    rst_n_async = 1'b1;
    @(posedge clk);
    #1;
    if (rst_n !== 1'b0)
      fail("synchronized reset left after one edge");
    @(posedge clk);
    #1;
    if (rst_n !== 1'b1)
      fail("synchronized reset still asserted after two edges");
    @(negedge clk);
    check_outputs();
    cycle(1'b1, 1'b0);
  endtask

  task automatic random_traffic();
    int push_percent;
    int pop_percent;
    int reset_at [$];
    bit do_push;
    bit do_pop;
    for (int i = 0; i < RESETS; i++)
      reset_at.push_back($urandom_range(OPERATIONS - 1));
    push_percent = 50;
    pop_percent = 50;
    for (int i = 0; i < OPERATIONS; i++) begin
      // Phases fill, drain, stay near full, or push and pop every cycle.
      if (i % PHASE_LENGTH == 0) begin
        case ($urandom_range(4))
          0: begin push_percent = 80; pop_percent = 30; end
          1: begin push_percent = 30; pop_percent = 80; end
          2: begin push_percent = 100; pop_percent = 100; end
          3: begin push_percent = 95; pop_percent = 60; end
          default: begin push_percent = 50; pop_percent = 50; end
        endcase
      end
      foreach (reset_at[j])
        if (reset_at[j] == i)
          reset_pulse();
      do_push = ($urandom_range(99) < push_percent) && (queue.size() < DEPTH);
      do_pop = ($urandom_range(99) < pop_percent) && (queue.size() > 0);
      cycle(do_push, do_pop);
    end
  endtask

  if (WIDTH * DEPTH > 4096) begin : regfile_probe
    initial begin
      $display("sur_fifo %0d x %0d: regfile kind %0d, %0d x %0d macros", DEPTH, WIDTH,
               dut.macros.u_ram.KIND, dut.macros.u_ram.ROWS, dut.macros.u_ram.COLUMNS);
      if (dut.macros.u_ram.KIND != EXPECTED_KIND)
        fail($sformatf("regfile kind %0d, expected %0d", dut.macros.u_ram.KIND, EXPECTED_KIND));
    end
  end else begin : flop_probe
    initial begin
      $display("sur_fifo %0d x %0d: flops", DEPTH, WIDTH);
      if (EXPECTED_KIND != -1)
        fail("flop build, expected regfiles");
    end
  end

  initial begin
    done = 1'b0;
    progress = 0;
    errors = 0;
    pushes = 0;
    pops = 0;
    full_cycles = 0;
    rst_n_async = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;

    repeat (3) @(negedge clk);
    rst_n_async = 1'b1;
    repeat (3) @(negedge clk);
    check_outputs();

    random_traffic();

    // drain
    while (queue.size() != 0)
      cycle(1'b0, 1'b1);

    $display("sur_fifo %0d x %0d: %0d pushes, %0d pops, %0d cycles full", DEPTH, WIDTH, pushes,
             pops, full_cycles);
    if (full_cycles == 0)
      fail("never filled");
    done = 1'b1;
  end

endmodule
