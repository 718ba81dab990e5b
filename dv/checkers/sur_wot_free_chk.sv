// Checks bound into every sur_wot_free
module sur_wot_free_chk #(
  parameter int DEPTH = 16,
  parameter int AW = 4,
  parameter int CW = 5
) (
  input logic          clk,
  input logic          rst_n,
  input logic          pop,
  input logic          head_valid,
  input logic          push,
  input logic [31:0]   push_token,
  input logic [31:0]   head_token,
  input logic          drop,
  input logic          scrub_en,
  input logic          scrub_hold,
  input logic          scrub_lap,
  input logic          err_valid,
  input logic          err_double,
  input logic          err_scrub,
  input logic          ram_wen,
  input logic [AW-1:0] ram_waddr,
  input logic          ram_ren,
  input logic [AW-1:0] ram_raddr,
  input logic          ram_read,
  input logic          ram_write,
  input logic          walk_read,
  input logic          walk_pending,
  input logic          read_pending,
  input logic          read_double,
  input logic          fix_go,
  input logic          fix_valid,
  input logic [1:0]    buffer_count,
  input logic [CW-1:0] ram_count
);

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  // The regfile returns undefined data for a row read while it is written.
  a_row_conflict:  assert property (!(ram_ren && ram_wen && ram_raddr == ram_waddr));

  // the walk and its write-back use idle cycles only
  a_walk_idle:     assert property (walk_read |-> !ram_read && !ram_write);
  a_fix_idle:      assert property (fix_go |-> !ram_read && !ram_write);
  a_one_read:      assert property (!(read_pending && walk_pending));
  a_double_kept:   assert property (walk_pending && read_double |=> !fix_valid);

  // read-ahead
  a_pop_head:      assert property (pop |-> head_valid);
  a_buffer_bound:  assert property (buffer_count <= 2);
  a_ram_bound:     assert property (ram_count <= CW'(DEPTH));
  a_drop_reported: assert property (drop |=> err_valid && err_double && !err_scrub);

  // walk reports and laps only from walk cycles
  a_scrub_report:  assert property (err_valid && err_scrub |-> $past(!scrub_hold));
  a_lap:           assert property (scrub_lap |-> $past(scrub_en && !scrub_hold));
  a_known:         assert property (!$isunknown({head_valid, drop, scrub_lap, err_valid, ram_wen, ram_ren}));

  // Handles held by the list, each given out once per push. A drop loses a
  // token that we cannot name, so the check ends with the first drop.
  bit   held[1 << 15];
  logic dropped;

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      held    <= '{default: 1'b0};
      dropped <= 1'b0;
    end else begin
      if (pop) held[head_token[14:0]] <= 1'b0;
      if (push) held[push_token[14:0]] <= 1'b1;
      if (drop) dropped <= 1'b1;
    end

  a_token_held: assert property (pop && !dropped |-> held[head_token[14:0]]);

endmodule

// Checks bound into every sur_wot_alloc
module sur_wot_alloc_chk (
  input logic        clk,
  input logic        rst_n,
  input logic        take,
  input logic        give,
  input logic [31:0] give_token,
  input logic [31:0] spare_token
);

  `include "sur_defs.vh"

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  // handles owned by live orders
  bit live[1 << SUR_HANDLE_W];

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) live <= '{default: 1'b0};
    else begin
      if (give) live[give_token[SUR_HANDLE_W-1:0]] <= 1'b0;
      if (take) live[spare_token[SUR_HANDLE_W-1:0]] <= 1'b1;
    end

  a_handle_free: assert property (take |-> !live[spare_token[SUR_HANDLE_W-1:0]]);

endmodule

bind sur_wot_alloc sur_wot_alloc_chk u_sur_wot_alloc_chk (
  .clk(clk),
  .rst_n(rst_n),
  .take(take),
  .give(give),
  .give_token(give_token),
  .spare_token(spare_token)
);

bind sur_wot_free sur_wot_free_chk #(
  .DEPTH(DEPTH),
  .AW(AW),
  .CW(CW)
) u_sur_wot_free_chk (
  .clk(clk),
  .rst_n(rst_n),
  .pop(pop),
  .head_valid(head_valid),
  .push(push),
  .push_token(push_token),
  .head_token(head_token),
  .drop(drop),
  .scrub_en(scrub_en),
  .scrub_hold(scrub_hold),
  .scrub_lap(scrub_lap),
  .err_valid(err_valid),
  .err_double(err_double),
  .err_scrub(err_scrub),
  .ram_wen(ram_wen),
  .ram_waddr(ram_waddr),
  .ram_ren(ram_ren),
  .ram_raddr(ram_raddr),
  .ram_read(ram_read),
  .ram_write(ram_write),
  .walk_read(walk_read),
  .walk_pending(walk_pending),
  .read_pending(read_pending),
  .read_double(read_double),
  .fix_go(fix_go),
  .fix_valid(fix_valid),
  .buffer_count(buffer_count),
  .ram_count(ram_count)
);
