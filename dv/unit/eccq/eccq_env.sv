// One sur_ecc_q against a model of its queue, driven as a unit drives it
//
// In the default mode the operation sources follow the stall as the launch
// arbiter does: a launch waits for the stall of the cycle before, and the
// operation's findings arrive up to SUR_TBL_LATE cycles after its launch, one
// source each. The scrub sources follow scrub_hold as the tables do: a finding
// leaves in the cycle after one in which the table saw scrub_hold low. With
// OVERFILL set, every source pushes at will and the queue is too small. WORST
// gives every source the longest delay and a finding on every operation.
module eccq_env #(
  parameter int SOURCES = 4,
  parameter int SCRUBS = 1,
  parameter int STALL_LEVEL = 4,
  parameter int SCRUB_LEVEL = 2,
  parameter int DEPTH = 0,
  parameter bit OVERFILL = 0,
  parameter bit WORST = 0,
  parameter int CYCLES = 40000
) (
  input  logic clk,
  output logic done,
  output int   checks,
  output int   errors
);
  `include "sur_defs.vh"

  // the sizing rule of the design document, section ECC reports
  localparam int NEEDED = STALL_LEVEL + SOURCES * (SUR_TBL_LATE + 1) + SCRUB_LEVEL + 2 * SCRUBS;
  localparam int QUEUE_DEPTH = (DEPTH != 0) ? DEPTH : (1 << $clog2(NEEDED));

  typedef struct {
    bit                  scrub;
    logic [SUR_ER_W-1:0] data;
  } entry_t;

  logic                         rst_n;
  logic [SOURCES-1:0]           push;
  logic [SOURCES*SUR_ER_W-1:0]  push_data;
  logic [SCRUBS-1:0]            scrub_push;
  logic [SCRUBS*SUR_ER_W-1:0]   scrub_data;
  logic                         scrub_hold;
  logic                         out_valid;
  logic [SUR_ER_W-1:0]          out_data;
  logic                         stall;
  logic                         lost;

  sur_ecc_q #(
    .SOURCES(SOURCES),
    .SCRUBS(SCRUBS),
    .DEPTH(QUEUE_DEPTH),
    .STALL_LEVEL(STALL_LEVEL),
    .SCRUB_LEVEL(SCRUB_LEVEL)
  ) dut (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .push_data(push_data),
    .scrub_push(scrub_push),
    .scrub_data(scrub_data),
    .scrub_hold(scrub_hold),
    .out_valid(out_valid),
    .out_data(out_data),
    .stall(stall),
    .lost(lost)
  );

  // model
  entry_t              queue[$];
  bit                  expect_valid;
  logic [SUR_ER_W-1:0] expect_data;
  bit                  expect_stall;
  bit                  expect_hold;
  bit                  expect_lost;
  int                  now;
  bit                  reset_seen;

  // statistics
  int                  findings;
  int                  reports;
  int                  largest;
  int                  stall_cycles;
  int                  hold_cycles;
  int                  lost_cycles;
  int                  busy_cycles;

  function automatic void fail(string message);
    errors++;
    $error("%m cycle %0d: %s", now, message);
  endfunction

  function automatic int count_of(bit scrub);
    int total = 0;
    foreach (queue[i]) if (queue[i].scrub == scrub) total++;
    return total;
  endfunction

  // Outputs of this cycle against the model, then the model takes the cycle.
  always @(posedge clk) begin
    entry_t head;
    bit     pop;
    int     room;
    int     taken;
    int     dropped;
    if (rst_n !== 1'b1 || !reset_seen) begin
      reset_seen = (rst_n === 1'b0);
      queue.delete();
      expect_valid = 0;
      expect_stall = 0;
      expect_hold  = 0;
      expect_lost  = 0;
    end else begin
      now++;
      checks++;
      if (out_valid !== expect_valid) fail($sformatf("out_valid %b, expected %b", out_valid, expect_valid));
      else if (out_valid && out_data !== expect_data)
        fail($sformatf("report %h, expected %h", out_data, expect_data));
      if (stall !== expect_stall) fail($sformatf("stall %b, expected %b", stall, expect_stall));
      if (scrub_hold !== expect_hold) fail($sformatf("scrub_hold %b, expected %b", scrub_hold, expect_hold));
      if (lost !== expect_lost) fail($sformatf("lost %b, expected %b", lost, expect_lost));
      if (out_valid) reports++;
      if (stall) stall_cycles++;
      if (scrub_hold) hold_cycles++;
      if (lost) lost_cycles++;

      // one report leaves per cycle
      pop = (queue.size() != 0);
      if (pop) head = queue.pop_front();
      expect_valid = pop;
      expect_data  = head.data;

      // findings of the cycle in source order, as long as there is room
      room    = QUEUE_DEPTH - queue.size();
      taken   = 0;
      dropped = 0;
      for (int s = 0; s < SOURCES + SCRUBS; s++) begin
        automatic bit valid = (s < SOURCES) ? push[s] : scrub_push[s-SOURCES];
        automatic logic [SUR_ER_W-1:0] data = (s < SOURCES) ? push_data[s*SUR_ER_W+:SUR_ER_W]
                                                  : scrub_data[(s-SOURCES)*SUR_ER_W+:SUR_ER_W];
        if (valid) begin
          findings++;
          if (taken < room) begin
            queue.push_back('{s >= SOURCES, data});
            taken++;
          end else begin
            dropped++;
          end
        end
      end
      if (taken > 1) busy_cycles++;
      if (queue.size() > largest) largest = queue.size();
      expect_stall = count_of(0) >= STALL_LEVEL;
      expect_hold  = count_of(1) >= SCRUB_LEVEL;
      expect_lost  = dropped != 0;
    end
  end

  // stimulus
  localparam int LATE = SUR_TBL_LATE;

  int unsigned delay [SOURCES];
  bit          finding_due [SOURCES][$];
  int unsigned scrub_backlog [SCRUBS];
  bit          scrub_granted [SCRUBS];
  bit          stall_seen;

  function automatic logic [SUR_ER_W-1:0] random_report();
    return SUR_ER_W'({$urandom, $urandom});
  endfunction

  // one cycle of traffic at the given rates, in percent
  task automatic cycle(int launch_pct, int finding_pct, int scrub_pct);
    bit op_find [SOURCES];
    @(negedge clk);
    push       = '0;
    scrub_push = '0;
    for (int s = 0; s < SOURCES; s++) push_data[s*SUR_ER_W+:SUR_ER_W] = random_report();
    for (int s = 0; s < SCRUBS; s++) scrub_data[s*SUR_ER_W+:SUR_ER_W] = random_report();

    if (OVERFILL) begin
      for (int s = 0; s < SOURCES; s++) push[s] = ($urandom_range(99) < finding_pct);
      for (int s = 0; s < SCRUBS; s++) scrub_push[s] = ($urandom_range(99) < scrub_pct);
    end else begin
      // A launch needs the stall of the cycle before low. The source with a
      // delay of d pushes for the operation launched d cycles ago.
      if (!stall_seen && $urandom_range(99) < launch_pct) begin
        for (int s = 0; s < SOURCES; s++) finding_due[s].push_back($urandom_range(99) < finding_pct);
      end else begin
        for (int s = 0; s < SOURCES; s++) finding_due[s].push_back(1'b0);
      end
      for (int s = 0; s < SOURCES; s++) begin
        if (finding_due[s].size() > delay[s]) push[s] = finding_due[s].pop_front();
      end

      // a table sends a waiting finding in the cycle after it saw scrub_hold low
      for (int s = 0; s < SCRUBS; s++) begin
        scrub_push[s] = scrub_granted[s];
        if (scrub_granted[s] && scrub_backlog[s] != 0) scrub_backlog[s]--;
        if ($urandom_range(99) < scrub_pct) scrub_backlog[s]++;
        scrub_granted[s] = !scrub_hold && scrub_backlog[s] > 0;
      end
    end
    stall_seen = stall;
  endtask

  task automatic quiet(int cycles);
    repeat (cycles) cycle(0, 0, 0);
  endtask

  initial begin
    done       = 1'b0;
    checks     = 0;
    errors     = 0;
    now        = 0;
    rst_n      = 1'b1;
    push       = '0;
    push_data  = '0;
    scrub_push = '0;
    scrub_data = '0;
    stall_seen = 1'b0;
    foreach (delay[s]) delay[s] = (s == 0 || WORST) ? LATE : $urandom_range(LATE);
    foreach (scrub_backlog[s]) begin
      scrub_backlog[s] = 0;
      scrub_granted[s] = 1'b0;
    end

    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // light, heavy and saturated phases, with quiet gaps that empty the queue
    for (int p = 0; p < 8; p++) begin
      automatic int launch_pct = (p % 4 == 3) ? 100 : $urandom_range(20, 100);
      automatic int finding_pct = (p % 4 == 3 || WORST) ? 100 : $urandom_range(5, 100);
      automatic int scrub_pct = (p % 4 == 3) ? 100 : $urandom_range(0, 100);
      repeat (CYCLES / 8) cycle(launch_pct, finding_pct, scrub_pct);
      foreach (scrub_backlog[s]) scrub_backlog[s] = 0;
      quiet(QUEUE_DEPTH + 2 * LATE + 4);
      if (queue.size() != 0) fail($sformatf("%0d findings still queued after a quiet gap", queue.size()));
    end

    $display("%m: %0d sources, %0d scrubs, depth %0d (rule %0d): %0d findings, %0d reports, largest %0d, %0d cycles with several findings, %0d stall, %0d hold, %0d lost",
             SOURCES, SCRUBS, QUEUE_DEPTH, NEEDED, findings, reports, largest, busy_cycles, stall_cycles, hold_cycles,
             lost_cycles);
    if (OVERFILL) begin
      if (lost_cycles == 0) fail("an overfilled queue never lost a finding");
    end else begin
      if (lost_cycles != 0) fail("a queue sized by the rule lost findings");
      if (stall_cycles == 0 || hold_cycles == 0 || busy_cycles == 0) fail("stall, scrub_hold or a multi-push cycle never seen");
      if (reports != findings) fail($sformatf("%0d findings but %0d reports", findings, reports));
    end
    done = 1'b1;
  end

endmodule
