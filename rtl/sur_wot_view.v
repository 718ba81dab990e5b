// View at P9 of the working-order table with the operation at P10 applied
//
// The operation one ahead has not committed yet when the checks run, so we
// apply its writes to the view twice, once for each outcome of the commit at
// P11, and let sur_wot_event and sur_wot_commit pick. The early close flags
// for sur_exp are worked out the same way.
module sur_wot_view #(
    parameter ORDERS = 32768
) (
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
  a_pend,
  a_taken,
  wot_ev_close_p9
);

  `include "sur_defs.vh"
  `include "sur_report_close.vh"

  localparam PEND_W = 2 + SUR_HANDLE_W;

  localparam [31:0] ORDERS_WORD = ORDERS;
  localparam [SUR_HANDLE_W:0] ORDERS_LIMIT = ORDERS_WORD[SUR_HANDLE_W:0];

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
  output [2*PEND_W-1:0] a_pend;
  output [1:0] a_taken;
  output [1:0] wot_ev_close_p9;

  wire [ SUR_TOKEN_W-1:0] d_take_token;
  wire [SUR_HANDLE_W-1:0] d_take_handle;
  wire [SUR_HANDLE_W-1:0] d_target;
  wire                    d_insert;
  wire                    d_mark;
  wire                    hit_target;
  wire                    hit_take;
  wire                    hit_mark;
  wire                    d_retire;
  wire                    hit_retire;
  wire [      PEND_W-1:0] mark_pend;

  genvar g;

  // An insert at P10 takes the spare, or with an empty free list the handle
  // given back at P11 in this cycle.
  assign d_take_token = spare_valid ? spare_token : bus_give_token;
  assign d_take_handle = d_take_token[SUR_HANDLE_W-1:0];
  assign d_target = d_handle;

  assign d_insert = d_valid & ((d_kind == SUR_OP_NEW) | (d_kind == SUR_OP_REPLACE));
  assign d_mark = d_valid & ((d_kind == SUR_OP_CANCEL) | (d_kind == SUR_OP_REPLACE));

  assign hit_target = d_valid & d_event & (d_target == c_handle);
  assign hit_take = d_insert & (d_take_handle == c_handle);
  assign hit_mark = d_mark & (d_target == c_handle);

  // a retire at P10 always commits and leaves a free record one generation on
  assign d_retire = d_valid & (d_kind == SUR_OP_CTL_ORDER_RETIRE) & ({1'b0, ctl_addr_p0} < {1'b0, ORDERS_LIMIT});
  assign hit_retire = d_retire & (ctl_addr_p0[SUR_HANDLE_W-1:0] == c_handle);
  assign mark_pend = {
    (d_kind == SUR_OP_REPLACE) ? d_take_handle : {SUR_HANDLE_W{1'b0}}, d_kind == SUR_OP_REPLACE, 1'b1
  };

  // One applied view per outcome of the commit at P11, which decides what an
  // event at P10 writes. A fresh record matters to a report only by its
  // state and generation.
  generate
    for (g = 0; g < 2; g = g + 1) begin : gen_applied
      reg [SUR_ORD_W-1:0] view_rec;

      always @* begin
        view_rec = c_rec;
        if (hit_target & d_v_rec_we[g]) begin
          view_rec = d_v_rec[g*SUR_ORD_W+:SUR_ORD_W];
        end else if (hit_retire) begin
          view_rec                         = {SUR_ORD_W{1'b0}};
          view_rec[SUR_ORD_GEN+:SUR_GEN_W] = retire_gen + {{(SUR_GEN_W - 1) {1'b0}}, 1'b1};
        end else if (hit_take) begin
          view_rec[SUR_ORD_STATE+:SUR_STATE_W] = SUR_ST_SENT;
          view_rec[SUR_ORD_GEN+:SUR_GEN_W]     = d_take_token[SUR_HANDLE_W+:SUR_GEN_W];
        end
      end

      assign a_rec[g*SUR_ORD_W+:SUR_ORD_W] = view_rec;
      assign a_pend[g*PEND_W+:PEND_W] = ((hit_target & d_v_pend_clear[g]) | hit_take | hit_retire) ? {PEND_W{1'b0}}
                                      : hit_mark ? mark_pend : c_pend;
      assign a_taken[g] = c_taken | hit_take;
    end
  endgenerate

  // The close flags for sur_exp must come early in P9, so we work them out
  // on every record the view can end with and let the commits pick. They
  // leave the checks out, because sur_exp never uses the flag of a report
  // that is not applied.
  wire [SUR_QTY_W-1:0] c_ev_qty = c_qty;
  wire [SUR_QTY_W-1:0] c_ev_leaves = c_leaves;
  wire bus_hit_c = bus_rec_we & (bus_rec_handle == c_read_handle);
  wire close_held = report_closes(c_kind, c_ev_qty, c_ev_leaves, c_read_leaves);
  wire close_bus = report_closes(c_kind, c_ev_qty, c_ev_leaves, bus_rec_leaves);
  wire close_as_is = bus_hit_c ? close_bus : close_held;
  wire [1:0] close_applied;

  generate
    for (g = 0; g < 2; g = g + 1) begin : gen_close_applied
      wire [SUR_QTY_W-1:0] leaves_written = d_v_rec[g*SUR_ORD_W+SUR_ORD_LEAVES+:SUR_QTY_W];
      assign close_applied[g] = (hit_target & d_v_rec_we[g]) ? report_closes(
          c_kind, c_ev_qty, c_ev_leaves, leaves_written
      ) : hit_retire ? report_closes(
          c_kind, c_ev_qty, c_ev_leaves, {SUR_QTY_W{1'b0}}
      ) : close_as_is;
    end
  endgenerate

  assign wot_ev_close_p9 = {
    c_report & ((l_valid & vdt_commit_p11) ? close_applied[1] : close_applied[0]), c_report & close_as_is
  };

endmodule
