// Outputs of sur_wot_view as sur_wot_event and sur_wot_commit read them: the
// link of an applied pending word only behind its replace flag
module wot_view_pend_link_view (
  clk,
  rst_n,
  c_report,
  c_kind,
  c_qty,
  c_leaves,
  c_rec,
  c_handle,
  c_pend,
  c_taken,
  c_read_handle,
  c_read_leaves,
  d_valid,
  d_kind,
  d_handle,
  d_event,
  d_v_rec_we,
  d_v_rec,
  d_v_pend_clear,
  l_valid,
  vdt_commit_p11,
  spare_valid,
  spare_token,
  bus_give_token,
  bus_rec_we,
  bus_rec_handle,
  bus_rec_leaves,
  ctl_addr_p0,
  retire_gen,
  a_rec,
  a_pend_seen,
  a_taken,
  wot_ev_close_p9
);

  `include "sur_defs.vh"

  localparam PEND_W = 2 + SUR_HANDLE_W;
  localparam PEND_REPLACE = 1;
  localparam PEND_LINK = 2;

  // the view has no clock, the miter's proof needs its ports
  input clk;
  input rst_n;
  input c_report;
  input [SUR_OP_W-1:0] c_kind;
  input [SUR_QTY_W-1:0] c_qty;
  input [SUR_QTY_W-1:0] c_leaves;
  input [SUR_ORD_W-1:0] c_rec;
  input [SUR_HANDLE_W-1:0] c_handle;
  input [PEND_W-1:0] c_pend;
  input c_taken;
  input [SUR_HANDLE_W-1:0] c_read_handle;
  input [SUR_QTY_W-1:0] c_read_leaves;
  input d_valid;
  input [SUR_OP_W-1:0] d_kind;
  input [SUR_HANDLE_W-1:0] d_handle;
  input d_event;
  input [1:0] d_v_rec_we;
  input [2*SUR_ORD_W-1:0] d_v_rec;
  input [1:0] d_v_pend_clear;
  input l_valid;
  input vdt_commit_p11;
  input spare_valid;
  input [SUR_TOKEN_W-1:0] spare_token;
  input [SUR_TOKEN_W-1:0] bus_give_token;
  input bus_rec_we;
  input [SUR_HANDLE_W-1:0] bus_rec_handle;
  input [SUR_QTY_W-1:0] bus_rec_leaves;
  input [SUR_CTL_ADDR_W-1:0] ctl_addr_p0;
  input [SUR_GEN_W-1:0] retire_gen;
  output [2*SUR_ORD_W-1:0] a_rec;
  output [2*PEND_W-1:0] a_pend_seen;
  output [1:0] a_taken;
  output [1:0] wot_ev_close_p9;

  wire [2*PEND_W-1:0] a_pend;

  sur_wot_view u_view (
    .c_report(c_report),
    .c_kind(c_kind),
    .c_qty(c_qty),
    .c_leaves(c_leaves),
    .c_rec(c_rec),
    .c_handle(c_handle),
    .c_pend(c_pend),
    .c_taken(c_taken),
    .c_read_handle(c_read_handle),
    .c_read_leaves(c_read_leaves),
    .d_valid(d_valid),
    .d_kind(d_kind),
    .d_handle(d_handle),
    .d_event(d_event),
    .d_v_rec_we(d_v_rec_we),
    .d_v_rec(d_v_rec),
    .d_v_pend_clear(d_v_pend_clear),
    .l_valid(l_valid),
    .vdt_commit_p11(vdt_commit_p11),
    .spare_valid(spare_valid),
    .spare_token(spare_token),
    .bus_give_token(bus_give_token),
    .bus_rec_we(bus_rec_we),
    .bus_rec_handle(bus_rec_handle),
    .bus_rec_leaves(bus_rec_leaves),
    .ctl_addr_p0(ctl_addr_p0),
    .retire_gen(retire_gen),
    .a_rec(a_rec),
    .a_pend(a_pend),
    .a_taken(a_taken),
    .wot_ev_close_p9(wot_ev_close_p9)
  );

  genvar g;

  generate
    for (g = 0; g < 2; g = g + 1) begin : gen_pend
      wire [PEND_W-1:0] pend = a_pend[g*PEND_W+:PEND_W];
      assign a_pend_seen[g*PEND_W+:PEND_LINK] = pend[PEND_LINK-1:0];
      assign a_pend_seen[g*PEND_W+PEND_LINK+:SUR_HANDLE_W] = pend[PEND_REPLACE] ? pend[PEND_LINK+:SUR_HANDLE_W]
                                                                    : {SUR_HANDLE_W{1'b0}};
    end
  endgenerate

endmodule
