// Assertions bound into every sur_rec_ram
module sur_rec_ram_chk #(
  parameter DEPTH  = 1024,
  parameter DATA_W = 32,
  parameter AW     = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input              clk,
  input              rst_n,
  input              en,
  input              we,
  input [AW-1:0]     addr,
  input [DATA_W-1:0] wdata,
  input              scrub_en,
  input              scrub_hold,
  input              scrub_join,
  input              scrub_lap,
  input              scrub_err_valid,
  input              init_done,

  // internal state of the table
  input              scrub_read,
  input [AW-1:0]     scrub_addr,
  input              writeback,
  input [AW-1:0]     writeback_addr,
  input [DATA_W-1:0] writeback_data
);

  // Shadow of every word, written by each port write in its own cycle
  logic [DATA_W-1:0] shadow [DEPTH];
  logic              write_go;
  bit                reset_seen = 1'b0;

  assign write_go = en && we && init_done;

  // Nothing is checked before the first reset edge, since a testbench may
  // start with the reset released and every register unknown. The flag is
  // given its 0 here because a random start state would draw it as well.
  always @(negedge rst_n) reset_seen <= 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int a = 0; a < DEPTH; a++) shadow[a] <= '0;
    end else if (write_go) begin
      shadow[addr] <= wdata;
    end
  end

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n || !reset_seen);

  // the scrub uses only cycles without an access, and one of them at a time
  a_scrub_free:     assert property (scrub_read |-> init_done && !en && scrub_en && !scrub_hold);
  a_scrub_joined:   assert property (scrub_read |-> scrub_join);
  a_writeback_free: assert property (writeback |-> init_done && !en);
  a_one_side:       assert property (!(scrub_read && writeback));

  // the walk, in order, with a lap pulse after the last address
  a_walk_range: assert property (int'(scrub_addr) < DEPTH);
  a_walk_step:  assert property (scrub_read |=> int'(scrub_addr) == (int'($past(scrub_addr)) + 1) % DEPTH);
  a_walk_stays: assert property (!scrub_read |=> $stable(scrub_addr));
  a_lap:        assert property (scrub_lap == $past(scrub_read && int'(scrub_addr) == DEPTH - 1));

  // a finding leaves after a cycle without scrub_hold, and a write-back never brings back an older word
  a_report_hold:     assert property (scrub_err_valid |-> $past(!scrub_hold));
  a_writeback_fresh: assert property (writeback |-> writeback_data == shadow[writeback_addr]);

  a_control_known: assert property (!$isunknown({scrub_lap, scrub_err_valid, init_done}));

endmodule

bind sur_rec_ram sur_rec_ram_chk #(
  .DEPTH(DEPTH),
  .DATA_W(DATA_W)
) rec_ram_checker (
  .clk(clk),
  .rst_n(rst_n),
  .en(en),
  .we(we),
  .addr(addr),
  .wdata(wdata),
  .scrub_en(scrub_en),
  .scrub_hold(scrub_hold),
  .scrub_join(scrub_join),
  .scrub_lap(scrub_lap),
  .scrub_err_valid(scrub_err_valid),
  .init_done(init_done),
  .scrub_read(scrub_read),
  .scrub_addr(scrub_addr),
  .writeback(writeback),
  .writeback_addr(finding_addr),
  .writeback_data(writeback_data)
);
