// Random traffic and bit-flip injection on one sur_ram_sp, against a reference array
module mem_ram_env #(
  parameter int DEPTH = 1024,
  parameter int WIDTH = 300,
  parameter int OPERATIONS = 4000,
  parameter int INJECTIONS = 60,
  parameter int SWEEP_LIMIT = 2048,
  // -1 for flops, else the macro kind code of sur_ram_sp
  parameter int EXPECTED_KIND = -1,
  parameter int REG_PINS = 0
) (
  input logic clk,
  output logic done,
  output int progress,
  output int errors
);

  localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic en;
  logic we;
  logic [AW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  sur_ram_sp #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .REG_PINS(REG_PINS)
  ) dut (
    .clk(clk),
    .en(en),
    .we(we),
    .addr(addr),
    .wdata(wdata),
    .rdata(rdata)
  );

  logic [WIDTH-1:0] model [DEPTH];
  bit written [DEPTH];
  int written_list [$];
  int corner_addresses [$];
  int corner_bits [$];
  int reads_checked;
  int flips;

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

  function automatic int pick_address();
    int choice;
    choice = $urandom_range(99);
    if (choice < 40 && written_list.size() > 0)
      return written_list[$urandom_range(written_list.size() - 1)];
    if (choice < 55)
      return corner_addresses[$urandom_range(corner_addresses.size() - 1)];
    return $urandom_range(DEPTH - 1);
  endfunction

  function automatic int pick_bit();
    if ($urandom_range(1) == 0)
      return corner_bits[$urandom_range(corner_bits.size() - 1)];
    return $urandom_range(WIDTH - 1);
  endfunction

  // One clock: drive right after a falling edge, let the rising edge act, and
  // check a read at the next falling edge. Registered pins take one idle clock
  // more, with another address and word on the port, so that the access is
  // done before the check or the next injection.
  task automatic cycle(input bit op_en, input bit op_we, input int address,
                       input logic [WIDTH-1:0] data);
    logic [WIDTH-1:0] expected;
    bit known;
    en = op_en;
    we = op_we;
    addr = AW'(address);
    wdata = data;
    expected = model[address];
    known = written[address];
    if (op_en && op_we) begin
      model[address] = data;
      if (!written[address])
        written_list.push_back(address);
      written[address] = 1'b1;
    end
    @(negedge clk);
    en = 1'b0;
    we = 1'b0;
    if (REG_PINS != 0) begin
      addr = AW'($urandom_range(DEPTH - 1));
      wdata = random_word();
      @(negedge clk);
    end
    if (op_en && !op_we && known) begin
      reads_checked++;
      if (rdata !== expected) begin
        errors++;
        $error("sur_ram_sp %0d x %0d: word %0d read %h, expected %h", DEPTH, WIDTH, address,
               rdata, expected);
      end
    end
    progress++;
  endtask

  task automatic random_traffic(input int operations);
    int choice;
    for (int i = 0; i < operations; i++) begin
      choice = $urandom_range(99);
      if (choice < 20)
        cycle(1'b0, 1'b0, 0, '0);
      else if (choice < 60)
        cycle(1'b1, 1'b1, pick_address(), random_word());
      else
        cycle(1'b1, 1'b0, pick_address(), '0);
    end
  endtask

  task automatic read_check(input int address);
    cycle(1'b1, 1'b0, address, '0);
  endtask

  // Only the low bits of the indices are used, as for any array index.
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic note_flip(input int address, input int position);
    model[address][position] = ~model[address][position];
    flips++;
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // a written word to corrupt, writing one first where needed
  task automatic injection_target(output int address);
    address = pick_address();
    if (!written[address])
      cycle(1'b1, 1'b1, address, random_word());
  endtask

  // Single and double flips through the RAM's own task, read back at once.
  // Every other round makes two calls in one time step.
  task automatic injections();
    int first;
    int second;
    int bit_a;
    int bit_b;
    for (int round = 0; round < INJECTIONS; round++) begin
      injection_target(first);
      bit_a = pick_bit();
      bit_b = -1;
      if (round % 3 != 0 && WIDTH > 1) begin
        do
          bit_b = pick_bit();
        while (bit_b == bit_a);
      end
      dut.inject(first, bit_a, bit_b);
      note_flip(first, bit_a);
      if (bit_b >= 0)
        note_flip(first, bit_b);

      if (round % 2 == 1 && DEPTH > 1) begin
        injection_target(second);
        if (second != first) begin
          bit_a = pick_bit();
          dut.inject(first, bit_a, -1);
          dut.inject(second, bit_a, -1);
          note_flip(first, bit_a);
          note_flip(second, bit_a);
          read_check(second);
        end
      end
      read_check(first);
    end
  endtask

  task automatic sweep();
    int count;
    count = 0;
    written_list.shuffle();
    foreach (written_list[i]) begin
      if (count < SWEEP_LIMIT)
        read_check(written_list[i]);
      count++;
    end
  endtask

  initial begin
    int kind;
    int macro_depth;
    int macro_width;

    done = 1'b0;
    progress = 0;
    errors = 0;
    reads_checked = 0;
    flips = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;

    kind = dut.USE_FLOPS ? -1 : dut.KIND;
    macro_depth = dut.MACRO_DEPTH;
    macro_width = dut.MACRO_WIDTH;
    if (kind == -1)
      $display("sur_ram_sp %0d x %0d: flops", DEPTH, WIDTH);
    else
      $display("sur_ram_sp %0d x %0d: macro kind %0d, %0d x %0d macros of %0d x %0d", DEPTH,
               WIDTH, kind, dut.ROWS, dut.COLUMNS, macro_depth, macro_width);
    if (kind != EXPECTED_KIND) begin
      errors++;
      $error("sur_ram_sp %0d x %0d: macro kind %0d, expected %0d", DEPTH, WIDTH, kind,
             EXPECTED_KIND);
    end

    // first and last words and the words on each side of a macro row boundary
    corner_addresses.push_back(0);
    corner_addresses.push_back(DEPTH - 1);
    for (int boundary = macro_depth; boundary < DEPTH; boundary += macro_depth) begin
      corner_addresses.push_back(boundary - 1);
      corner_addresses.push_back(boundary);
    end
    corner_bits.push_back(0);
    corner_bits.push_back(WIDTH - 1);
    for (int boundary = macro_width; boundary < WIDTH; boundary += macro_width) begin
      corner_bits.push_back(boundary - 1);
      corner_bits.push_back(boundary);
    end

    @(negedge clk);
    random_traffic(OPERATIONS);
    injections();
    random_traffic(OPERATIONS / 4);
    sweep();

    $display("sur_ram_sp %0d x %0d: %0d reads checked, %0d bits flipped", DEPTH, WIDTH,
             reads_checked, flips);
    done = 1'b1;
  end

endmodule
