// Assertions bound into every sur_tbl
module sur_tbl_chk #(
  parameter DEPTH       = 16384,
  parameter DATA_W      = 128,
  parameter BUF_DEPTH   = 32,
  parameter LATE_WRITES = 14,
  parameter SCRUB_REPORTS = 1,
  parameter AW          = $clog2(DEPTH),
  parameter LANES       = (DATA_W + 63) / 64
) (
  input                        clk,
  input                        rst_n,
  input                        rd_en,
  input [AW-1:0]               rd_addr,
  input                        rd_valid,
  input [DATA_W-1:0]           rd_data,
  input                        rd_single,
  input                        rd_double,
  input                        wr_en,
  input [AW-1:0]               wr_addr,
  input [DATA_W-1:0]           wr_data,
  input                        scrub_en,
  input                        walk_en,
  input                        scrub_hold,
  input                        scrub_lap,
  input                        scrub_ready,
  input                        scrub_join,
  input                        scrub_part_single,
  input                        scrub_part_double,
  input                        scrub_word_single,
  input                        scrub_word_double,
  input                        scrub_valid,
  input                        rewrite,
  input                        err_valid,
  input [AW-1:0]               err_addr,
  input                        err_double,
  input                        err_scrub,
  input                        stall_req,
  input                        init_done,

  // internal state of the table
  input                        init_active,
  input                        scrub_take,
  input [AW-1:0]               scrub_addr,
  input [AW-1:0]               parked_addr,
  input                        scrub_mode,
  input                        walk_swap,
  input                        scrub_push,
  input [1:0]                  scrub_head,
  input [1:0]                  scrub_tail,
  input                        rewrite_push,
  input [AW-1:0]               rewrite_addr,
  input [DATA_W-1:0]           rewrite_data,
  input                        read_hit,
  input [3:0]                  bank_read,
  input [3:0]                  bank_write,
  input [3:0]                  bank_drain,
  input [3:0]                  bank_writeback,
  input [3:0]                  bank_scrub,
  input                        wr_park,
  input [1:0]                  wb_bank,
  input [AW-3:0]               wb_row,
  input [DATA_W+8*LANES-1:0]   wb_word,
  input [BUF_DEPTH-1:0]        buffer_valid,
  input [BUF_DEPTH*AW-1:0]     buffer_addr,
  input [$clog2(BUF_DEPTH+1)-1:0] buffer_count,
  input [BUF_DEPTH*4-1:0]      buffer_bank,
  input [BUF_DEPTH*(DATA_W+8*LANES)-1:0] buffer_word,
  input [3:0]                  drain_ready,
  input [4*BUF_DEPTH-1:0]      drain_entry,
  input [4*(AW-2)-1:0]         drain_row,
  input [4*(DATA_W+8*LANES)-1:0] drain_word,
  input [2:0]                  scrub_queue_count
);

`include "sur_defs.vh"

  localparam SLICES        = (AW + 1) / 2;
  localparam SCRUB_LATENCY = SUR_TBL_RD_LAT + 1;
  localparam WORD_W        = DATA_W + 8 * LANES;

  // reference fold, written apart from the table's own
  function automatic [AW-1:0] address_of(input [1:0] bank, input [AW-3:0] row);
    logic [2*SLICES-1:0] padded;
    logic [1:0] fold;
    padded = '0;
    padded[AW-1:2] = row;
    fold = bank;
    for (int s = 1; s < SLICES; s++) fold ^= padded[2*s +: 2];
    address_of = {row, fold};
  endfunction

  function automatic [1:0] address_bank(input [AW-1:0] address);
    logic [2*SLICES-1:0] padded;
    padded = '0;
    padded[AW-1:0] = address;
    address_bank = '0;
    for (int s = 0; s < SLICES; s++) address_bank ^= padded[2*s +: 2];
  endfunction

  // Shadow of every word, updated by each write in its own cycle. A read sees
  // the shadow as it was before the write of the same cycle.
  logic [DATA_W-1:0] shadow [DEPTH];
  logic [DATA_W-1:0] expect_data [SUR_TBL_RD_LAT];
  logic [AW-1:0]     expect_addr [SUR_TBL_RD_LAT];
  logic              read_go;
  logic              write_go;
  logic              reset_seen;
  logic [DATA_W-1:0] expect_writeback;
  logic [AW-1:0]     writeback_addr;
  bit                written_since_walk [DEPTH];
  logic [DATA_W-1:0] rewritten [DEPTH];
  logic              duplicate_entry;
  int                occupied;
  logic [3:0]        queue_rewrite;
  logic              rewrite_head;

  assign read_go  = rd_en && init_done;
  assign write_go = wr_en && init_done;

  // Unknown outputs are checked only after the first reset, because a reset
  // synchronizer above the table can leave rst_n unknown for a few cycles.
  // Until then reset_seen is unknown itself, which leaves the check vacuous.
  always @(negedge rst_n) reset_seen <= 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int a = 0; a < DEPTH; a++) shadow[a] <= '0;
    end else begin
      if (read_go) begin
        expect_data[0] <= shadow[rd_addr];
        expect_addr[0] <= rd_addr;
      end
      for (int s = 1; s < SUR_TBL_RD_LAT; s++) begin
        expect_data[s] <= expect_data[s-1];
        expect_addr[s] <= expect_addr[s-1];
      end
      if (write_go) shadow[wr_addr] <= wr_data;
      if (|bank_writeback && rewrite_head) shadow[writeback_addr] <= rewritten[writeback_addr];
    end
  end

  // owner rewrites as they enter the write-back queue
  always @(posedge clk) begin
    if (rewrite_push) rewritten[rewrite_addr] <= rewrite_data;
  end

  // which entries of the scrub queue are rewrites
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) queue_rewrite <= '0;
    else if (scrub_push) queue_rewrite[scrub_tail] <= rewrite_push;
  end

  assign rewrite_head = queue_rewrite[scrub_head];

  // Writes since the last walk read of each word. A write in the cycle of
  // the walk read cannot reach the same word (a_no_write_on_scrub_read).
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int a = 0; a < DEPTH; a++) written_since_walk[a] <= 1'b0;
    end else begin
      if (scrub_take) written_since_walk[scrub_addr] <= 1'b0;
      if (write_go) written_since_walk[wr_addr] <= 1'b1;
    end
  end

  always_comb begin
    writeback_addr   = address_of(wb_bank, wb_row);
    expect_writeback = shadow[writeback_addr];
  end

  // buffer bookkeeping
  always_comb begin
    duplicate_entry = 1'b0;
    occupied = 0;
    for (int i = 0; i < BUF_DEPTH; i++) begin
      if (buffer_valid[i]) occupied++;
      for (int j = i + 1; j < BUF_DEPTH; j++) begin
        if (buffer_valid[i] && buffer_valid[j] && buffer_addr[i*AW +: AW] == buffer_addr[j*AW +: AW])
          duplicate_entry = 1'b1;
      end
    end
  end

  // Entry behind each bank's drain offer. The offer is registered a cycle
  // ahead, so its row and word must still match the entry when it is used.
  logic [4*BUF_DEPTH-1:0] bank_entries;
  logic [3:0]             offer_matches;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      offer_matches[b] = 1'b0;
      for (int i = 0; i < BUF_DEPTH; i++) begin
        bank_entries[b*BUF_DEPTH + i] = buffer_valid[i] && buffer_bank[i*4 + b];
        if (drain_entry[b*BUF_DEPTH + i])
          offer_matches[b] = bank_entries[b*BUF_DEPTH + i]
                          && buffer_addr[i*AW + 2 +: AW-2] == drain_row[b*(AW-2) +: AW-2]
                          && buffer_word[i*WORD_W +: WORD_W] == drain_word[b*WORD_W +: WORD_W];
      end
    end
  end

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  // access rules
  a_idle_before_init: assert property (!init_done |-> !(rd_en || wr_en || scrub_take));
  a_init_stays:       assert property (init_done |=> init_done);
  a_rd_range:         assert property (rd_en |-> int'(rd_addr) < DEPTH);
  a_wr_range:         assert property (wr_en |-> int'(wr_addr) < DEPTH);

  // The walks: in order, the scrub walk only with scrub_en and the second walk only with walk_en and
  // without scrub_en, neither with scrub_hold, and a lap pulse after the last address of the scrub walk.
  // A change of walk swaps the two positions and takes nothing. The swap checks start in a cycle out of
  // reset, because a swap asked for in the cycle that reset ends does not happen.
  a_scrub_range:      assert property (int'(scrub_addr) < DEPTH);
  a_parked_range:     assert property (int'(parked_addr) < DEPTH);
  a_take_allowed:     assert property (scrub_take |-> (scrub_en || walk_en) && !scrub_hold);
  a_take_mode:        assert property (scrub_take |-> scrub_mode == scrub_en && !walk_swap);
  a_walk_step:        assert property (scrub_take |=> int'(scrub_addr) == (int'($past(scrub_addr)) + 1) % DEPTH);
  a_walk_stays:       assert property (!scrub_take && !walk_swap |=> $stable(scrub_addr) && $stable(scrub_mode));
  a_walk_swap:        assert property (rst_n && walk_swap |=> scrub_addr == $past(parked_addr) && parked_addr == $past(scrub_addr)
                                                    && scrub_mode == $past(scrub_en));
  a_parked_stays:     assert property (!walk_swap |=> $stable(parked_addr));
  a_no_walk_no_swap:  assert property (!walk_en |-> scrub_mode);
  a_lap:              assert property (scrub_lap == $past(scrub_take && scrub_mode && int'(scrub_addr) == DEPTH - 1));

  // scrub reports leave only after a cycle without scrub_hold, and never beside a read report
  a_scrub_report_hold: assert property (err_scrub |-> err_valid && $past(!scrub_hold));

  // a joined walk takes its address only with every table of its word, and
  // without reports its findings leave on the result port alone
  a_take_joined:      assert property (scrub_take |-> scrub_ready && scrub_join);
  a_ready_when_taken: assert property (scrub_ready && scrub_join |-> scrub_take);
  a_word_flags:       assert property (!(scrub_word_single && scrub_word_double));
  if (SCRUB_REPORTS == 0) begin : gen_results_only
    a_no_scrub_report: assert property (!err_scrub);
    a_no_second_walk:  assert property (!walk_en && !rewrite);
  end

  // The second walk and rewrites share the decode and the write-back queue
  // with the scrub walk, which is only safe for a table that walks alone. Such
  // a table ties scrub_join high and feeds its part flags back as word flags.
  a_walk_alone:       assert property (walk_en || rewrite || !scrub_mode
                                       |-> scrub_join && scrub_word_single == scrub_part_single
                                           && scrub_word_double == scrub_part_double);

  // the scrub write-back drop rule relies on this
  a_no_write_on_scrub_read: assert property (|bank_scrub |-> !(write_go && wr_addr == scrub_addr));

  // a read that hits the buffer leaves its bank to drains
  a_hit_skips_bank:  assert property (read_go && read_hit |-> bank_read == 4'b0000);
  a_miss_uses_bank:  assert property (read_go && !read_hit |-> bank_read == 4'b0001 << address_bank(rd_addr));

  // one access per bank
  for (genvar b = 0; b < 4; b++) begin : gen_bank
    a_one_access: assert property ($onehot0({init_active, bank_read[b], bank_write[b], bank_drain[b],
                                             bank_writeback[b], bank_scrub[b]}));

    // drain offer
    a_offer_onehot: assert property (drain_ready[b] |-> $onehot(drain_entry[b*BUF_DEPTH +: BUF_DEPTH]));
    a_offer_none:   assert property (!drain_ready[b] |-> drain_entry[b*BUF_DEPTH +: BUF_DEPTH] == '0);
    a_offer_entry:  assert property (drain_ready[b] |-> offer_matches[b]);
    a_drain_offer:  assert property (bank_drain[b] |-> drain_ready[b]);

    // An entry parked for two cycles always has an offer in its bank, so the
    // early pick costs no drain cycles beyond the first.
    a_offer_made:   assert property (|(bank_entries[b*BUF_DEPTH +: BUF_DEPTH] & $past(bank_entries[b*BUF_DEPTH +: BUF_DEPTH]))
                                     |-> drain_ready[b]);
  end

  // write buffer
  a_no_overflow:   assert property (!(wr_park && &buffer_valid));
  a_count:         assert property (int'(buffer_count) == occupied);
  a_unique:        assert property (!duplicate_entry);
  a_stall_covers:  assert property (!stall_req |-> int'(buffer_count) + LATE_WRITES + 1 <= BUF_DEPTH);
  a_stall_mark:    assert property (stall_req == (int'(buffer_count) >= BUF_DEPTH - LATE_WRITES - 1));
  a_scrub_queue:   assert property (int'(scrub_queue_count) <= 4);

  // latency
  a_rd_latency:    assert property (read_go |-> ##SUR_TBL_RD_LAT rd_valid);
  a_rd_issued:     assert property (rd_valid |-> $past(read_go, SUR_TBL_RD_LAT));
  a_rd_flags:      assert property (rd_single || rd_double |-> rd_valid);
  a_rd_known:      assert property (rd_valid |-> !$isunknown({rd_data, rd_single, rd_double}));
  a_control_known: assert property (reset_seen |-> !$isunknown({rd_valid, scrub_lap, scrub_valid, err_valid, err_scrub,
                                                                 stall_req, init_done}));
  a_scrub_latency: assert property (scrub_take && scrub_mode |-> ##SCRUB_LATENCY scrub_valid);
  a_scrub_issued:  assert property (scrub_valid |-> $past(scrub_take && scrub_mode, SCRUB_LATENCY));

  // data
  a_read_after_write: assert property (rd_valid && !rd_double |-> rd_data == expect_data[SUR_TBL_RD_LAT-1]);
  a_writeback_fresh:  assert property (|bank_writeback && !rewrite_head |-> wb_word[DATA_W-1:0] == expect_writeback);
  a_rewrite_fresh:    assert property (|bank_writeback && rewrite_head |-> !written_since_walk[writeback_addr]);

  // Redundant with the shadow, but the write of the cycle before a read is the
  // tightest case of a two-cycle read, so it gets a check of its own.
  a_previous_write: assert property (read_go && $past(write_go) && rd_addr == $past(wr_addr)
                                     |-> ##SUR_TBL_RD_LAT rd_valid && (rd_double || rd_data == $past(wr_data, SUR_TBL_RD_LAT + 1)));

  // a read error takes the report port in the cycle of its data
  a_read_reported: assert property (rd_valid && (rd_single || rd_double)
                                    |-> err_valid && !err_scrub && err_addr == expect_addr[SUR_TBL_RD_LAT-1]
                                        && err_double == rd_double);

endmodule

// The walk inputs are taken as the table uses them, because a table with
// SCRUB_ALONE leaves them open.
bind sur_tbl sur_tbl_chk #(
  .DEPTH(DEPTH),
  .DATA_W(DATA_W),
  .BUF_DEPTH(BUF_DEPTH),
  .LATE_WRITES(LATE_WRITES),
  .SCRUB_REPORTS(SCRUB_REPORTS)
) tbl_checker (
  .clk(clk),
  .rst_n(rst_n),
  .rd_en(rd_en),
  .rd_addr(rd_addr),
  .rd_valid(rd_valid),
  .rd_data(rd_data),
  .rd_single(rd_single),
  .rd_double(rd_double),
  .wr_en(wr_en),
  .wr_addr(wr_addr),
  .wr_data(wr_data),
  .scrub_en(scrub_en),
  .walk_en(second_walk),
  .scrub_hold(scrub_hold),
  .scrub_lap(scrub_lap),
  .scrub_ready(scrub_ready),
  .scrub_join(walk_joined),
  .scrub_part_single(scrub_part_single),
  .scrub_part_double(scrub_part_double),
  .scrub_word_single(word_single),
  .scrub_word_double(word_double),
  .scrub_valid(scrub_valid),
  .rewrite(rewrite_go),
  .err_valid(err_valid),
  .err_addr(err_addr),
  .err_double(err_double),
  .err_scrub(err_scrub),
  .stall_req(stall_req),
  .init_done(init_done),
  .init_active(init_active),
  .scrub_take(scrub_take),
  .scrub_addr(scrub_addr),
  .parked_addr(parked_addr),
  .scrub_mode(scrub_mode_q),
  .walk_swap(walk_swap),
  .scrub_push(scrub.s2_push),
  .scrub_head(scrub.head),
  .scrub_tail(scrub.tail),
  .rewrite_push(scrub.s2_rewrite && scrub.s2_push),
  .rewrite_addr(scrub.s2_addr),
  .rewrite_data(rewrite_word),
  .read_hit(rd_hit),
  .bank_read(bank_read),
  .bank_write(bank_write),
  .bank_drain(bank_drain),
  .bank_writeback(bank_writeback),
  .bank_scrub(bank_scrub),
  .wr_park(wr_park),
  .wb_bank(wb_bank),
  .wb_row(wb_row),
  .wb_word(wb_word),
  .buffer_valid(wbuf.entry_valid),
  .buffer_addr(wbuf.entry_addr),
  .buffer_count(wbuf.count),
  .buffer_bank(wbuf.entry_bank),
  .buffer_word(wbuf.entry_word),
  .drain_ready(drain_ready),
  .drain_entry(wbuf.drain_entry),
  .drain_row(drain_row),
  .drain_word(drain_word),
  .scrub_queue_count(scrub.count)
);
