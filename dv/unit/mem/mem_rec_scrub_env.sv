// One sur_rec_ram under random traffic with its scrub walk, checked against a word model
module mem_rec_scrub_env #(
  parameter int DEPTH = 12,
  parameter int DATA_W = 70,
  parameter int ROW_LIMIT = 16,
  parameter int CYCLES = 40000
) (
  input  logic clk,
  output logic done,
  output int   checks,
  output int   errors
);

  localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int LANES = (DATA_W + 63) / 64;
  localparam int BANKS = (DEPTH > 2 * ROW_LIMIT) ? 4 : (DEPTH > ROW_LIMIT) ? 2 : 1;
  localparam int BANK_DEPTH = (DEPTH + BANKS - 1) / BANKS;
  localparam int READ_LATENCY = 2;
  localparam int QUIET = 8;

  typedef enum int {
    WORD_CLEAN,
    WORD_SINGLE,
    WORD_DOUBLE,
    WORD_FIXING
  } word_state_e;

  typedef struct {
    bit          read;
    int          addr;
    logic [DATA_W-1:0] data;
    word_state_e state;
  } read_expect_t;

  typedef struct {
    int addr;
    bit double_error;
  } finding_t;

  logic              rst_n;
  logic              en;
  logic              we;
  logic [AW-1:0]     addr;
  logic [DATA_W-1:0] wdata;
  logic [DATA_W-1:0] rd_data;
  logic              rd_single;
  logic              rd_double;
  logic              scrub_en;
  logic              scrub_hold;
  logic              scrub_lap;
  logic              scrub_err_valid;
  logic [AW-1:0]     scrub_err_addr;
  logic              scrub_err_double;
  logic              init_done;
  logic              scrub_part_single;
  logic              scrub_part_double;

  sur_rec_ram #(
    .DEPTH(DEPTH),
    .DATA_W(DATA_W),
    .ROW_LIMIT(ROW_LIMIT)
  ) dut (
    .clk(clk),
    .rst_n(rst_n),
    .en(en),
    .we(we),
    .addr(addr),
    .wdata(wdata),
    .rd_data(rd_data),
    .rd_single(rd_single),
    .rd_double(rd_double),
    .scrub_en(scrub_en),
    .scrub_hold(scrub_hold),
    .scrub_join(1'b1),
    .scrub_ready(),
    .scrub_part_single(scrub_part_single),
    .scrub_part_double(scrub_part_double),
    .scrub_word_single(scrub_part_single),
    .scrub_word_double(scrub_part_double),
    .scrub_lap(scrub_lap),
    .scrub_err_valid(scrub_err_valid),
    .scrub_err_addr(scrub_err_addr),
    .scrub_err_double(scrub_err_double),
    .init_done(init_done)
  );

  // word model
  logic [DATA_W-1:0] model [DEPTH];
  word_state_e       state [DEPTH];
  read_expect_t      reads[$];
  finding_t          findings[$];
  int                walk;
  bit                lap_due;
  bit                hold_before;
  int                now;

  // coverage of the cases the scrub must handle
  int                laps;
  int                scrub_reads;
  int                singles_reported;
  int                doubles_reported;
  int                writebacks;
  int                writebacks_dropped;
  int                held_reports;
  int                races_directed;

  function automatic void fail(string message);
    errors++;
    $error("%m cycle %0d: %s", now, message);
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value;
    for (int i = 0; i < DATA_W; i += 32) value[i+:32] = $urandom;
    return value;
  endfunction

  // A single flips one bit anywhere, a double two bits of lane 0.
  task automatic damage(int address, bit two);
    int lane_bits = (DATA_W < 64) ? DATA_W : 64;
    int bit_a = $urandom_range(lane_bits - 1);
    int bit_b = -1;
    if (two) begin
      do bit_b = $urandom_range(1) ? $urandom_range(lane_bits - 1) : DATA_W + $urandom_range(7);
      while (bit_b == bit_a);
    end else begin
      bit_a = $urandom_range(DATA_W + 8 * LANES - 1);
    end
    dut.inject(address, bit_a, bit_b);
    state[address] = two ? WORD_DOUBLE : WORD_SINGLE;
  endtask

  // Checks on the values before the edge, then the model steps past it.
  always @(posedge clk) begin
    read_expect_t due;
    finding_t     finding;
    bit           scrub_read;
    if (rst_n === 1'b1 && init_done === 1'b1) begin
      now++;

      // operation reads, exactly two cycles after the request
      if (reads.size() == READ_LATENCY) begin
        due = reads.pop_front();
        if (due.read) begin
          checks++;
          case (due.state)
            WORD_CLEAN:
              if (rd_single || rd_double) fail($sformatf("read of %0d flagged a clean word", due.addr));
            WORD_SINGLE:
              if (!rd_single || rd_double) fail($sformatf("read of %0d missed a single-bit error", due.addr));
            WORD_DOUBLE:
              if (!rd_double) fail($sformatf("read of %0d missed a double-bit error", due.addr));
            default:
              if (rd_double) fail($sformatf("read of %0d flagged a double on a word being fixed", due.addr));
          endcase
          if (due.state != WORD_DOUBLE && rd_data !== due.data)
            fail($sformatf("read of %0d returned %h, expected %h", due.addr, rd_data, due.data));
        end else if (rd_single || rd_double) begin
          fail("error flags without a read");
        end
      end

      // findings leave in the order of their scrub reads, one cycle after a cycle without scrub_hold
      if (scrub_err_valid) begin
        checks++;
        if (hold_before) fail("scrub finding left while scrub_hold was high");
        if (findings.size() == 0) begin
          fail($sformatf("scrub finding for %0d without an error", scrub_err_addr));
        end else begin
          finding = findings.pop_front();
          if (int'(scrub_err_addr) != finding.addr || scrub_err_double != finding.double_error)
            fail($sformatf("scrub finding for %0d double %b, expected %0d double %b", scrub_err_addr,
                           scrub_err_double, finding.addr, finding.double_error));
          if (finding.double_error) doubles_reported++;
          else singles_reported++;
        end
      end

      // lap one cycle after the last address was taken
      if (scrub_lap !== lap_due) fail($sformatf("scrub_lap %b, expected %b", scrub_lap, lap_due));
      if (scrub_lap) laps++;

      // The walk address is the model's. A read is taken only in a free cycle
      // with scrub_en and without scrub_hold, and never while a finding waits.
      scrub_read = dut.scrub_read;
      lap_due = 1'b0;
      if (scrub_read) begin
        checks++;
        scrub_reads++;
        if (en || !scrub_en || scrub_hold) fail("scrub read in a cycle that does not allow one");
        if (findings.size() != 0) fail("scrub read while a finding waits");
        if (int'(dut.scrub_addr) != walk) fail($sformatf("scrub read of %0d, walk is at %0d", dut.scrub_addr, walk));
        case (state[walk])
          WORD_SINGLE: begin
            findings.push_back('{walk, 1'b0});
            state[walk] = WORD_FIXING;
          end
          WORD_DOUBLE: findings.push_back('{walk, 1'b1});
          default: ;
        endcase
        lap_due = (walk == DEPTH - 1);
        walk = (walk + 1) % DEPTH;
      end

      if (dut.writeback) writebacks++;
      if (dut.writeback_pending && dut.finding_overwritten) writebacks_dropped++;
      if (dut.scrub_decode_valid && dut.scrub_single && !dut.scrub_double
          && !(dut.scrub_decode_keep && !dut.decode_overwritten))
        writebacks_dropped++;
      if (dut.finding_valid && scrub_hold) held_reports++;

      // the access of this cycle
      if (en && we) begin
        model[addr] = wdata;
        state[addr] = WORD_CLEAN;
      end
      reads.push_back('{en && !we, int'(addr), model[addr], state[addr]});
      hold_before = scrub_hold;
    end else begin
      if (rst_n === 1'b1 && (scrub_err_valid || scrub_lap || dut.scrub_read))
        fail("scrub active before init_done");
    end
  end

  // inputs change after the falling edge
  function automatic void set(bit access, bit write, int address, bit enable, bit hold);
    en         = access;
    we         = write;
    addr       = AW'(address);
    wdata      = random_data();
    scrub_en   = enable;
    scrub_hold = hold;
  endfunction

  task automatic drive(bit access, bit write, int address, bit enable, bit hold);
    @(negedge clk);
    set(access, write, address, enable, hold);
  endtask

  // Free cycles without scrub_hold or new scrub reads let every finding leave
  // and every write-back land, so words being fixed are clean from here on.
  task automatic quiet();
    repeat (QUIET) drive(0, $urandom_range(1), $urandom_range(DEPTH - 1), 0, 0);
    foreach (state[a]) if (state[a] == WORD_FIXING) state[a] = WORD_CLEAN;
  endtask

  // a phase of random traffic, errors and scrub controls
  task automatic phase(int cycles, int access_pct, int hold_pct, int off_pct, int damage_pct);
    int target;
    bit enable = 1;
    bit hold = 0;
    repeat (cycles) begin
      if ($urandom_range(99) < 3) enable = ($urandom_range(99) >= off_pct);
      if ($urandom_range(99) < 20) hold = ($urandom_range(99) < hold_pct);
      @(negedge clk);
      if ($urandom_range(999) < damage_pct) begin
        target = $urandom_range(DEPTH - 1);
        if (state[target] == WORD_CLEAN) damage(target, $urandom_range(99) < 25);
      end
      set($urandom_range(99) < access_pct, $urandom_range(1), $urandom_range(DEPTH - 1), enable, hold);
      if ($urandom_range(99) < 2) quiet();
    end
    quiet();
  endtask

  // A single-bit word is scrubbed and then written from one to four cycles
  // later, with reads of other words in between that keep the write-back out.
  task automatic race(int offset);
    int target;
    int other;
    drive(1, 0, 0, 0, 0);
    target = walk;
    if (state[target] != WORD_CLEAN) drive(1, 1, target, 0, 0);
    damage(target, 0);
    drive(0, 0, 0, 1, 0);
    #1;
    while (!dut.scrub_read) begin
      drive(0, 0, 0, 1, 0);
      #1;
    end
    races_directed++;
    for (int k = 1; k < offset; k++) begin
      do other = $urandom_range(DEPTH - 1); while (other == target);
      drive(1, 0, other, 0, 0);
    end
    drive(1, 1, target, 0, 0);
    quiet();
  endtask

  // Reset in mid-traffic with scrub_en high: the sweep clears every word and
  // the walk starts again at 0.
  task automatic reset_midway();
    repeat ($urandom_range(20, 60)) drive($urandom_range(1), $urandom_range(1), $urandom_range(DEPTH - 1), 1, 0);
    #1;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    reads.delete();
    findings.delete();
    lap_due = 1'b0;
    walk    = 0;
    foreach (model[a]) begin
      model[a] = '0;
      state[a] = WORD_CLEAN;
    end
    rst_n = 1'b1;
    while (!init_done) @(negedge clk);
  endtask

  initial begin
    done       = 1'b0;
    checks     = 0;
    errors     = 0;
    rst_n      = 1'b1;
    en         = 1'b0;
    we         = 1'b0;
    addr       = '0;
    wdata      = '0;
    scrub_en   = 1'b1;
    scrub_hold = 1'b0;
    walk       = 0;
    lap_due    = 1'b0;
    now        = 0;
    foreach (model[a]) begin
      model[a] = '0;
      state[a] = WORD_CLEAN;
    end

    // The walk must stay put through reset and the sweep, even with scrub_en.
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < BANK_DEPTH; c++) begin
      if (init_done) fail($sformatf("init_done after %0d sweep cycles", c));
      @(negedge clk);
    end
    if (!init_done) fail("init_done missing after the sweep");

    // every word reads as zero and the walk finds nothing
    for (int a = 0; a < DEPTH; a++) drive(1, 0, a, 1, 0);
    quiet();

    phase(CYCLES / 4, 60, 0, 0, 20);
    phase(CYCLES / 4, 90, 30, 10, 40);
    phase(CYCLES / 4, 40, 60, 20, 40);
    for (int r = 0; r < 40; r++) race(1 + r % 4);
    phase(CYCLES / 8, 75, 10, 5, 30);
    reset_midway();
    phase(CYCLES / 8, 75, 10, 5, 30);

    // the word model holds every word, and the walk left none unfixed
    for (int a = 0; a < DEPTH; a++) drive(1, 0, a, 0, 0);
    quiet();
    for (int a = 0; a < DEPTH; a++) begin
      if (state[a] == WORD_DOUBLE) drive(1, 1, a, 0, 0);
    end
    drive(0, 0, 0, 1, 0);
    repeat (3 * DEPTH + QUIET) drive(0, 0, 0, 1, 0);
    for (int a = 0; a < DEPTH; a++) drive(1, 0, a, 0, 0);
    quiet();
    if (findings.size() != 0) fail($sformatf("%0d scrub findings never left", findings.size()));

    $display("%m: depth %0d in %0d banks: %0d scrub reads, %0d laps, %0d single and %0d double findings, %0d write-backs, %0d dropped, %0d reports held, %0d races",
             DEPTH, BANKS, scrub_reads, laps, singles_reported, doubles_reported, writebacks, writebacks_dropped,
             held_reports, races_directed);
    if (laps < 3 || singles_reported == 0 || doubles_reported == 0 || writebacks == 0 || writebacks_dropped == 0
        || held_reports == 0)
      fail("a scrub case was never reached");
    done = 1'b1;
  end

endmodule
