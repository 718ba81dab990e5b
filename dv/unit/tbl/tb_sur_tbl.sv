// Unit testbench of sur_tbl
module tb_sur_tbl;
  import tbl_params_pkg::*;
  import tbl_env_pkg::*;

  localparam int WATCHDOG_CYCLES = 3_000_000;

  logic clk = 1'b0;

  always #(PERIOD / 2) clk = ~clk;

  tbl_if tif (.clk(clk));

  // A table on its own joins its own walk and its part is the word. With
  // SCRUB_ALONE the table must ignore those inputs, so we drive them wrong.
  logic scrub_ready;
  logic scrub_part_single;
  logic scrub_part_double;

  sur_tbl #(
    .DEPTH(DEPTH),
    .DATA_W(DATA_W),
    .BUF_DEPTH(BUF_DEPTH),
    .LATE_WRITES(LATE_WRITES),
    .SCRUB_ALONE(SCRUB_ALONE)
  ) dut (
    .clk(clk),
    .rst_n(tif.rst_n),
    .rd_en(tif.rd_en),
    .rd_addr(tif.rd_addr),
    .rd_valid(tif.rd_valid),
    .rd_data(tif.rd_data),
    .rd_single(tif.rd_single),
    .rd_double(tif.rd_double),
    .wr_en(tif.wr_en),
    .wr_addr(tif.wr_addr),
    .wr_data(tif.wr_data),
    .scrub_en(tif.scrub_en),
    .scrub_hold(tif.scrub_hold),
    .scrub_lap(tif.scrub_lap),
    .scrub_ready(scrub_ready),
    .scrub_join(!SCRUB_ALONE),
    .scrub_part_single(scrub_part_single),
    .scrub_part_double(scrub_part_double),
    .scrub_word_single(SCRUB_ALONE ? !scrub_part_single : scrub_part_single),
    .scrub_word_double(SCRUB_ALONE ? !scrub_part_double : scrub_part_double),
    .scrub_valid(tif.scrub_valid),
    .scrub_result_addr(tif.scrub_result_addr),
    .scrub_single(tif.scrub_single),
    .scrub_double(tif.scrub_double),
    .scrub_syndrome(tif.scrub_syndrome),
    .walk_en(SCRUB_ALONE),
    .walk_data(),
    .rewrite(SCRUB_ALONE),
    .rewrite_data({DATA_W{SCRUB_ALONE}}),
    .err_valid(tif.err_valid),
    .err_addr(tif.err_addr),
    .err_double(tif.err_double),
    .err_syndrome(tif.err_syndrome),
    .err_scrub(tif.err_scrub),
    .stall_req(tif.stall_req),
    .init_done(tif.init_done)
  );

  // bit flips requested by the environment
  always @(tif.inject_count) begin
    if (tif.inject_count != 0) begin
      case (tif.inject_bank)
        0: dut.gen_bank[0].ram.inject(tif.inject_row, tif.inject_a, tif.inject_b);
        1: dut.gen_bank[1].ram.inject(tif.inject_row, tif.inject_a, tif.inject_b);
        2: dut.gen_bank[2].ram.inject(tif.inject_row, tif.inject_a, tif.inject_b);
        default: dut.gen_bank[3].ram.inject(tif.inject_row, tif.inject_a, tif.inject_b);
      endcase
    end
  end

  assign tif.buffer_count    = int'(dut.wbuf.count);
  assign tif.scrub_take      = dut.scrub_take;
  assign tif.scrub_walk_addr = dut.scrub_addr;
  assign tif.scrub_report_waiting = dut.report_valid;

  always @(posedge clk) begin
    if (tif.rst_n) begin
      if (|dut.bank_writeback) tif.writebacks++;
      if (dut.scrub.s2_valid && !dut.scrub.s2_hit && dut.scrub.s2_single && !dut.scrub.s2_double
          && !dut.scrub.s2_keep_next)
        tif.drops_early++;
      if (|(dut.scrub.queue_valid & dut.scrub.queue_writeback & dut.scrub.queue_overwritten)) begin
        if (|dut.bank_write) tif.drops_direct++;
        else tif.drops_buffered++;
      end
    end
  end

  // Read-after-write cases, taken from the table's own decisions: how the
  // write of the previous cycle was handled, and whether the word sat in an
  // entry that drained in the read's cycle or the one before.
  logic          last_write;
  logic [AW-1:0] last_write_addr;
  logic          last_direct;
  logic          last_parked;
  logic          last_coalesced;
  logic          last_drain_rewrite;
  logic [3:0]    last_released;
  logic [AW-1:0] last_released_addr [4];
  logic          raw_read;
  logic          drained_before;

  assign raw_read = dut.rd_go && last_write && dut.rd_addr == last_write_addr;

  always_comb begin
    drained_before = 1'b0;
    for (int b = 0; b < 4; b++) begin
      if (last_released[b] && last_released_addr[b] == dut.rd_addr) drained_before = 1'b1;
    end
  end

  always @(posedge clk or negedge tif.rst_n) begin
    if (!tif.rst_n) begin
      last_write    <= 1'b0;
      last_released <= '0;
    end else begin
      if (raw_read && last_direct) tif.raw_direct++;
      if (raw_read && last_parked) tif.raw_parked++;
      if (raw_read && last_coalesced) tif.raw_coalesced++;
      if (raw_read && last_drain_rewrite) tif.raw_drain_rewrite++;
      if (dut.rd_go && |(dut.wbuf.rd_match & dut.wbuf.drained)) tif.raw_drain_same++;
      if (dut.rd_go && drained_before) tif.raw_drain_before++;
      last_write         <= dut.wr_go;
      last_write_addr    <= dut.wr_addr;
      last_direct        <= |dut.bank_write;
      last_parked        <= dut.wr_park;
      last_coalesced     <= dut.wr_go && dut.wr_hit;
      last_drain_rewrite <= |(dut.wbuf.rewritten & dut.wbuf.drained);
      last_released      <= dut.wbuf.released;
      for (int b = 0; b < 4; b++)
        last_released_addr[b] <= AW'(address_in_bank(b, int'(dut.drain_row[b*(AW-2) +: AW-2])));
    end
  end

  initial begin
    tbl_test test;
    string scenario;
    // released until the first reset edge, so the start state is never trusted
    tif.rst_n      = 1'b1;
    tif.inject_count = 0;
    tif.raw_direct        = 0;
    tif.raw_parked        = 0;
    tif.raw_coalesced     = 0;
    tif.raw_drain_rewrite = 0;
    tif.raw_drain_same    = 0;
    tif.raw_drain_before  = 0;
    tif.writebacks        = 0;
    tif.drops_early       = 0;
    tif.drops_direct      = 0;
    tif.drops_buffered    = 0;
    tif.rd_en      = 1'b0;
    tif.wr_en      = 1'b0;
    tif.scrub_en   = 1'b0;
    tif.scrub_hold = 1'b0;
    tif.rd_addr    = '0;
    tif.wr_addr    = '0;
    tif.wr_data    = '0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    $display("scenario %s, DEPTH %0d, DATA_W %0d, BUF_DEPTH %0d, LATE_WRITES %0d", scenario, DEPTH, DATA_W,
             BUF_DEPTH, LATE_WRITES);
    test = new(tif);
    test.run(scenario);
    if (test.env.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", test.env.errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG_CYCLES);
  end
endmodule
