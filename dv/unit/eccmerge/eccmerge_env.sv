// One sur_ecc_merge against a model of its FIFOs, driven as sur_wot drives it
//
// Operations launch while the stall seen three cycles earlier was low, which
// is how the launch arbiter answers the stall, and each brings a finding on
// every source with a chance set by the phase, REACH cycles after its launch
// at the latest. The FIRST source also reports on its own, as the free list
// does when it reads a run of bad entries. Scrub findings leave in the cycle
// after one in which the table saw scrub_hold low and no operation finding.
// With SHORT set the FIFOs are sized for four cycles less than the findings
// take, and a lost finding must be flagged.
module eccmerge_env #(
  parameter bit SHORT = 0
) (
  input  logic clk,
  input  string scenario,
  output logic done,
  output int   checks,
  output int   errors
);
  `include "sur_defs.vh"

  localparam int SOURCES = 12;
  localparam int FIRST = SOURCES - 1;
  localparam int STALL_LEVEL = 1;
  localparam int SCRUB_LEVEL = 1;
  localparam int LAUNCH_LAG = 2;
  localparam int SHORTFALL = SHORT ? 4 : 0;

  // reach of the sources of sur_wot: eight index ways, record, pending word,
  // EXECID and the free list
  function automatic int reach_of(int s);
    if (s < 8) return 4;
    if (s < 10) return 7;
    if (s == 10) return 3;
    return 0;
  endfunction


  // the reach the FIFOs are sized for
  function automatic int sized_reach(int s);
    return (s == FIRST || reach_of(s) <= SHORTFALL) ? 0 : reach_of(s) - SHORTFALL;
  endfunction

  function automatic logic [SOURCES*8-1:0] reach_vector();
    logic [SOURCES*8-1:0] vector;
    for (int s = 0; s < SOURCES; s++) vector[s*8+:8] = 8'(sized_reach(s));
    return vector;
  endfunction

  function automatic logic [SOURCES*SUR_TID_W-1:0] table_vector();
    logic [SOURCES*SUR_TID_W-1:0] vector;
    for (int s = 0; s < SOURCES; s++) vector[s*SUR_TID_W+:SUR_TID_W] = SUR_TID_W'(s);
    return vector;
  endfunction

  logic                  rst_n;
  logic [SOURCES-1:0]    err_valid;
  logic [SOURCES-1:0]    err_scrub;
  logic [SOURCES-1:0]    err_double;
  logic [SOURCES*16-1:0] err_addr;
  logic                  scrub_hold;
  logic                  out_valid;
  logic                  out_double;
  logic [SUR_TID_W-1:0]  out_table;
  logic [15:0]           out_addr;
  logic                  stall;
  logic                  lost;

  sur_ecc_merge #(
    .SOURCES(SOURCES),
    .TABLES(table_vector()),
    .REACH(reach_vector()),
    .FIRST(FIRST),
    .STALL_LEVEL(STALL_LEVEL),
    .SCRUB_LEVEL(SCRUB_LEVEL),
    .LAUNCH_LAG(LAUNCH_LAG)
  ) dut (
    .clk(clk),
    .rst_n(rst_n),
    .err_valid(err_valid),
    .err_scrub(err_scrub),
    .err_double(err_double),
    .err_addr(err_addr),
    .scrub_hold(scrub_hold),
    .out_valid(out_valid),
    .out_double(out_double),
    .out_table(out_table),
    .out_addr(out_addr),
    .stall(stall),
    .lost(lost)
  );

  // model
  typedef struct {
    bit          scrub;
    bit          double_bit;
    logic [15:0] addr;
  } entry_t;

  entry_t queue[SOURCES][$];
  bit     expect_valid;
  bit     expect_first;
  bit     expect_stall;
  bit     expect_hold;
  bit     expect_lost;
  bit     reset_seen;
  int     now;

  // statistics
  int findings;
  int reports;
  int lost_cycles;
  int stall_cycles;
  int hold_cycles;
  int all_cycles;
  int full_seen;
  int largest[SOURCES];

  function automatic void fail(string message);
    errors++;
    $error("%m cycle %0d: %s", now, message);
  endfunction

  function automatic int count_of(int s, bit scrub);
    int total = 0;
    foreach (queue[s][i]) if (queue[s][i].scrub == scrub) total++;
    return total;
  endfunction

  // the sizing rule of the design document, section ECC reports
  function automatic int model_depth(int s);
    return STALL_LEVEL + LAUNCH_LAG + 1 + sized_reach(s) + SCRUB_LEVEL + 1;
  endfunction

  // Outputs of this cycle against the model, then the model takes the cycle.
  always @(posedge clk) begin
    int source;
    bit pushed;
    bit dropped;
    bit stall_next;
    bit hold_next;
    if (rst_n !== 1'b1 || !reset_seen) begin
      reset_seen = (rst_n === 1'b0);
      foreach (queue[s]) queue[s].delete();
      expect_valid = 0;
      expect_first = 0;
      expect_stall = 0;
      expect_hold  = 0;
      expect_lost  = 0;
    end else begin
      now++;
      checks++;
      if (out_valid !== expect_valid) fail($sformatf("out_valid %b, expected %b", out_valid, expect_valid));
      if (stall !== expect_stall) fail($sformatf("stall %b, expected %b", stall, expect_stall));
      if (scrub_hold !== expect_hold) fail($sformatf("scrub_hold %b, expected %b", scrub_hold, expect_hold));
      if (lost !== expect_lost) fail($sformatf("lost %b, expected %b", lost, expect_lost));
      if (stall) stall_cycles++;
      if (scrub_hold) hold_cycles++;
      if (lost) lost_cycles++;

      // the report names its source by the table id
      if (out_valid === 1'b1) begin
        reports++;
        source = int'(out_table);
        if (source >= SOURCES || queue[source].size() == 0) begin
          fail($sformatf("report from source %0d, which holds nothing", source));
        end else begin
          automatic entry_t head = queue[source].pop_front();
          if (out_double !== head.double_bit || out_addr !== head.addr)
            fail($sformatf("source %0d reported %b %h, expected %b %h", source, out_double, out_addr,
                           head.double_bit, head.addr));
        end
        if (expect_first && source != FIRST) fail($sformatf("source %0d served while the first source waited", source));
      end

      // marks from the FIFOs as they start this cycle and its pushes
      expect_valid = 0;
      stall_next   = 0;
      hold_next    = 0;
      dropped      = 0;
      for (int s = 0; s < SOURCES; s++) begin
        pushed = (err_valid[s] === 1'b1);
        if (queue[s].size() != 0) expect_valid = 1;
        if (count_of(s, 0) + int'(pushed && !err_scrub[s]) >= STALL_LEVEL) stall_next = 1;
        if (count_of(s, 1) + int'(pushed && err_scrub[s]) >= SCRUB_LEVEL) hold_next = 1;
      end
      expect_first = (queue[FIRST].size() != 0);
      if (&err_valid) all_cycles++;
      for (int s = 0; s < SOURCES; s++) begin
        if (err_valid[s] === 1'b1) begin
          findings++;
          if (queue[s].size() == model_depth(s)) begin
            dropped = 1;
          end else begin
            queue[s].push_back('{err_scrub[s], err_double[s], err_addr[s*16+:16]});
          end
        end
        if (queue[s].size() > largest[s]) largest[s] = queue[s].size();
        if (queue[s].size() == model_depth(s)) full_seen++;
      end
      expect_stall = stall_next;
      expect_hold  = hold_next;
      expect_lost  = dropped;
    end
  end

  // stimulus
  localparam int HORIZON = 64;

  bit          op_due[SOURCES][HORIZON];
  int unsigned scrub_backlog[SOURCES];
  bit          scrub_granted[SOURCES];
  bit          stall_history[4];
  int unsigned slot;
  int          launches;
  int          only_source;
  bit          stream_on_stall;

  // one cycle at the given rates in percent; worst gives every finding its reach
  task automatic cycle(int launch_pct, int finding_pct, int stream_pct, int scrub_pct, bit worst);
    bit launch;
    @(negedge clk);
    err_valid  = '0;
    err_scrub  = '0;
    err_double = SOURCES'({$urandom, $urandom});
    err_addr   = {6{$urandom}};

    // A launch needs the stall of three cycles ago low.
    launch = !stall_history[2] && ($urandom_range(99) < launch_pct);
    if (launch) begin
      launches++;
      for (int s = 0; s < SOURCES; s++) begin
        if (s != FIRST && (only_source < 0 || only_source == s) && $urandom_range(99) < finding_pct) begin
          automatic int delay = (worst || SHORT) ? reach_of(s) : $urandom_range(reach_of(s));
          op_due[s][(slot+delay)%HORIZON] = 1'b1;
        end
      end
    end
    if ((stream_on_stall ? stall : 1'b1) && $urandom_range(99) < stream_pct) op_due[FIRST][slot] = 1'b1;

    // one finding a cycle on each port, an operation's first
    for (int s = 0; s < SOURCES; s++) begin
      if (op_due[s][slot]) begin
        err_valid[s] = 1'b1;
        op_due[s][slot] = 1'b0;
      end else if (scrub_granted[s]) begin
        err_valid[s] = 1'b1;
        err_scrub[s] = 1'b1;
        if (scrub_backlog[s] != 0) scrub_backlog[s]--;
      end
      if ($urandom_range(99) < scrub_pct) scrub_backlog[s]++;
      scrub_granted[s] = !scrub_hold && scrub_backlog[s] > 0 && !op_due[s][(slot+1)%HORIZON];
    end

    stall_history = {stall, stall_history[0:2]};
    slot = (slot + 1) % HORIZON;
  endtask

  task automatic quiet(int cycles);
    repeat (cycles) cycle(0, 0, 0, 0, 0);
  endtask

  task automatic drained();
    quiet(2 * HORIZON);
    foreach (queue[s]) if (queue[s].size() != 0) fail($sformatf("source %0d still holds %0d after a quiet gap", s, queue[s].size()));
  endtask

  initial begin
    done       = 1'b0;
    checks     = 0;
    errors     = 0;
    now        = 0;
    rst_n      = 1'b0;
    err_valid  = '0;
    err_scrub  = '0;
    err_double = '0;
    err_addr   = '0;
    slot       = 0;
    launches   = 0;
    only_source = -1;
    stream_on_stall = 1'b0;
    stall_history = '{default: 1'b0};
    foreach (scrub_backlog[s]) begin
      scrub_backlog[s] = 0;
      scrub_granted[s] = 1'b0;
    end
    foreach (op_due[s, i]) op_due[s][i] = 1'b0;

    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    if (SHORT && scenario != "lost") begin
      done = 1'b1;
    end else begin
      case (scenario)
        // every source with a finding in the same cycle, the first source streaming
        "all_sources": begin
          for (int p = 0; p < 6; p++) begin
            repeat (300) cycle(100, 100, (p % 2) ? 100 : 0, 100, p >= 3);
            foreach (scrub_backlog[s]) scrub_backlog[s] = 0;
            drained();
          end
          if (all_cycles == 0) fail("no cycle with a finding on every source");
        end
        // Findings on one source at a time at its reach, while the first
        // source streams from the stall on and keeps the drain busy, so each
        // FIFO takes every finding in flight.
        "full": begin
          stream_on_stall = 1'b1;
          for (int s = 0; s < SOURCES; s++) begin
            if (s == FIRST) continue;
            only_source = s;
            repeat (200) cycle(100, 100, 100, 100, 1);
            foreach (scrub_backlog[x]) scrub_backlog[x] = 0;
            drained();
            if (largest[s] < model_depth(s) - SCRUB_LEVEL - 1)
              fail($sformatf("source %0d held at most %0d of %0d", s, largest[s], model_depth(s)));
          end
          only_source = -1;
          repeat (2000) cycle(100, 100, 100, 100, 1);
          foreach (scrub_backlog[x]) scrub_backlog[x] = 0;
          drained();
          if (full_seen == 0) fail("no FIFO ever filled");
        end
        // sparse findings under full launch: each stalls, and what is in flight lands
        "stall": begin
          for (int p = 0; p < 20; p++) begin
            repeat (400) cycle(100, 2 + p, 0, 0, 1);
            drained();
          end
          if (stall_cycles == 0) fail("the stall never rose");
        end
        // scrub findings alone never stall, and scrub_hold keeps them in bounds
        "scrub": begin
          for (int p = 0; p < 4; p++) begin
            repeat (2000) cycle(0, 0, 0, 25 * (p + 1), 0);
            foreach (scrub_backlog[s]) scrub_backlog[s] = 0;
            drained();
          end
          if (stall_cycles != 0) fail("scrub findings raised the stall");
          if (hold_cycles == 0) fail("scrub_hold never rose");
        end
        // FIFOs short of the rule lose findings, and lost says so
        "lost": begin
          repeat (2000) cycle(100, 100, 0, 0, 1);
          drained();
        end
        default: begin
          for (int p = 0; p < 10; p++) begin
            automatic int launch_pct = $urandom_range(10, 100);
            automatic int finding_pct = $urandom_range(1, 60);
            automatic int stream_pct = (p % 3 == 2) ? $urandom_range(0, 100) : 0;
            automatic int scrub_pct = $urandom_range(0, 60);
            repeat (4000) cycle(launch_pct, finding_pct, stream_pct, scrub_pct, p % 2);
            foreach (scrub_backlog[s]) scrub_backlog[s] = 0;
            drained();
          end
        end
      endcase

      $display("%m %s: %0d launches, %0d findings, %0d reports, %0d lost, %0d stall, %0d hold, %0d cycles with every source, %0d full, largest %p",
               scenario, launches, findings, reports, lost_cycles, stall_cycles, hold_cycles, all_cycles, full_seen,
               largest);
      if (SHORT) begin
        if (lost_cycles == 0) fail("FIFOs short of the rule never lost a finding");
      end else begin
        if (lost_cycles != 0) fail("FIFOs sized by the rule lost findings");
        if (reports != findings) fail($sformatf("%0d findings but %0d reports", findings, reports));
      end
      done = 1'b1;
    end
  end

endmodule
