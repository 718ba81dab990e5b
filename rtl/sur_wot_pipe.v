// Stages P0 to P10 of the working-order table
//
// Every stage holds what its operation has learned so far: the index
// lookups, the taken ways of its insert buckets, its record and pending word.
// We merge each table read into the stage it returns to and let a
// sur_wot_snoop per stage apply the commit at P11 on top, so the checks at
// P9 see every write of the operations ahead.
module sur_wot_pipe #(
    parameter ORDERS     = 32768,
    parameter INDEX_SETS = 8192
) (
  clk,
  rst_n,
  op_valid_p0,
  op_kind_p0,
  p0_op,
  p0_event,
  p0_token_ok,
  p0_rec_addr,
  p0_found,
  p0_handle,
  ctl_table_p0,
  clear_sub,
  idx_rd_word,
  idx_rd_single,
  idx_rd_double,
  rec_rd_data,
  rec_rd_single,
  rec_rd_double,
  pend_rd_data,
  pend_rd_single,
  pend_rd_double,
  bus_idx_we,
  bus_idx_insert,
  bus_idx_sub,
  bus_idx_way,
  bus_idx_ways,
  bus_idx_clear,
  bus_idx_set,
  bus_idx_key,
  bus_idx_handle,
  bus_rec_we,
  bus_rec_handle,
  bus_rec_data,
  bus_pend_we,
  bus_pend_handle,
  bus_pend_data,
  bus_take,
  rec_rd_en,
  rec_rd_addr,
  cur_valid,
  cur_kind,
  cur_op,
  cur_a_found,
  cur_a_handle,
  cur_rec,
  cur_pend,
  cur_dbe,
  cur_sbe,
  nxt_a_found,
  nxt_a_handle,
  nxt_a_place,
  nxt_clear_ways,
  nxt_b_found,
  nxt_taken,
  nxt_rec,
  nxt_pend,
  nxt_dbe,
  nxt_ev_taken
);

  `include "sur_defs.vh"
  `include "sur_wot_fields.vh"

  localparam HANDLE_AW = $clog2(ORDERS);

  input clk;
  input rst_n;
  input op_valid_p0;
  input [SUR_OP_W-1:0] op_kind_p0;
  input [OP_W-1:0] p0_op;
  input p0_event;
  input p0_token_ok;
  input [HANDLE_AW-1:0] p0_rec_addr;
  input p0_found;
  input [SUR_HANDLE_W-1:0] p0_handle;
  input [SUR_TID_W-1:0] ctl_table_p0;
  input clear_sub;
  input [2*WAYS*IDX_W-1:0] idx_rd_word;
  input [2*WAYS-1:0] idx_rd_single;
  input [2*WAYS-1:0] idx_rd_double;
  input [SUR_ORD_W-1:0] rec_rd_data;
  input rec_rd_single;
  input rec_rd_double;
  input [PEND_W-1:0] pend_rd_data;
  input pend_rd_single;
  input pend_rd_double;
  input bus_idx_we;
  input bus_idx_insert;
  input bus_idx_sub;
  input [1:0] bus_idx_way;
  input [WAYS-1:0] bus_idx_ways;
  input bus_idx_clear;
  input [SET_W-1:0] bus_idx_set;
  input [KEY_W-1:0] bus_idx_key;
  input [SUR_HANDLE_W-1:0] bus_idx_handle;
  input bus_rec_we;
  input [SUR_HANDLE_W-1:0] bus_rec_handle;
  input [SUR_ORD_W-1:0] bus_rec_data;
  input bus_pend_we;
  input [SUR_HANDLE_W-1:0] bus_pend_handle;
  input [PEND_W-1:0] bus_pend_data;
  input bus_take;
  output rec_rd_en;
  output [HANDLE_AW-1:0] rec_rd_addr;
  output [STAGES-1:0] cur_valid;
  output [STAGES*SUR_OP_W-1:0] cur_kind;
  output [STAGES*OP_W-1:0] cur_op;
  output [STAGES-1:0] cur_a_found;
  output [STAGES*SUR_HANDLE_W-1:0] cur_a_handle;
  output [STAGES*SUR_ORD_W-1:0] cur_rec;
  output [STAGES*PEND_W-1:0] cur_pend;
  output [STAGES-1:0] cur_dbe;
  output [STAGES-1:0] cur_sbe;
  output [ST_LAST-1:0] nxt_a_found;
  output [ST_LAST*SUR_HANDLE_W-1:0] nxt_a_handle;
  output [ST_LAST*3-1:0] nxt_a_place;
  output [ST_LAST*2*WAYS-1:0] nxt_clear_ways;
  output [ST_LAST-1:0] nxt_b_found;
  output [ST_LAST*2*WAYS-1:0] nxt_taken;
  output [ST_LAST*SUR_ORD_W-1:0] nxt_rec;
  output [ST_LAST*PEND_W-1:0] nxt_pend;
  output [ST_LAST-1:0] nxt_dbe;
  output [ST_LAST-1:0] nxt_ev_taken;

  // stage registers, stage k at slice k-1
  reg  [             ST_LAST-1:0] st_valid;
  reg  [    ST_LAST*SUR_OP_W-1:0] st_kind;
  reg  [        ST_LAST*OP_W-1:0] st_op;
  reg  [             ST_LAST-1:0] st_a_found;
  reg  [ST_LAST*SUR_HANDLE_W-1:0] st_a_handle;
  reg  [           ST_LAST*3-1:0] st_a_place;
  reg  [      ST_LAST*2*WAYS-1:0] st_clear_ways;
  reg  [             ST_LAST-1:0] st_a_override;
  reg  [             ST_LAST-1:0] st_b_found;
  reg  [             ST_LAST-1:0] st_b_override;
  reg  [      ST_LAST*2*WAYS-1:0] st_taken;
  reg  [      ST_LAST*2*WAYS-1:0] st_taken_override;
  reg  [   ST_LAST*SUR_ORD_W-1:0] st_rec;
  reg  [             ST_LAST-1:0] st_rec_override;
  reg  [      ST_LAST*PEND_W-1:0] st_pend;
  reg  [             ST_LAST-1:0] st_pend_override;
  reg  [             ST_LAST-1:0] st_rec_read;
  reg  [             ST_LAST-1:0] st_dbe;
  reg  [             ST_LAST-1:0] st_sbe;
  reg  [             ST_LAST-1:0] st_ev_taken;

  // the rest of every stage, of which the last uses only part
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            STAGES*3-1:0] cur_a_place;
  wire [       STAGES*2*WAYS-1:0] cur_clear_ways;
  wire [              STAGES-1:0] cur_a_override;
  wire [              STAGES-1:0] cur_b_found;
  wire [              STAGES-1:0] cur_b_override;
  wire [       STAGES*2*WAYS-1:0] cur_taken;
  wire [       STAGES*2*WAYS-1:0] cur_taken_override;
  wire [              STAGES-1:0] cur_rec_override;
  wire [              STAGES-1:0] cur_pend_override;
  wire [              STAGES-1:0] cur_rec_read;
  wire [              STAGES-1:0] cur_ev_taken;
  /* verilator lint_on UNUSEDSIGNAL */

  // next values, written into stage k+1
  wire [             ST_LAST-1:0] nxt_a_override;
  wire [             ST_LAST-1:0] nxt_b_override;
  wire [      ST_LAST*2*WAYS-1:0] nxt_taken_override;
  wire [             ST_LAST-1:0] nxt_rec_override;
  wire [             ST_LAST-1:0] nxt_pend_override;
  wire [             ST_LAST-1:0] nxt_rec_read;
  wire [             ST_LAST-1:0] nxt_sbe;

  // index read data
  wire [              2*WAYS-1:0] idx_way_valid;
  wire [              2*WAYS-1:0] idx_hit_a;
  wire [              2*WAYS-1:0] idx_hit_b;
  reg  [        SUR_HANDLE_W-1:0] idx_handle_a;
  reg  [                     2:0] idx_place_a;
  wire                            idx_found_a;
  wire                            idx_found_b;

  genvar k;
  genvar g;

  // stage 0 from the launch decode
  assign cur_valid          = {st_valid, op_valid_p0};
  assign cur_kind           = {st_kind, op_kind_p0};
  assign cur_op             = {st_op, p0_op};
  assign cur_a_found        = {st_a_found, p0_found};
  assign cur_a_handle       = {st_a_handle, p0_handle};
  assign cur_a_place        = {st_a_place, 3'd0};
  assign cur_clear_ways     = {st_clear_ways, {2 * WAYS{1'b0}}};
  assign cur_a_override     = {st_a_override, 1'b0};
  assign cur_b_found        = {st_b_found, 1'b0};
  assign cur_b_override     = {st_b_override, 1'b0};
  assign cur_taken          = {st_taken, {2 * WAYS{1'b0}}};
  assign cur_taken_override = {st_taken_override, {2 * WAYS{1'b0}}};
  assign cur_rec            = {st_rec, {SUR_ORD_W{1'b0}}};
  assign cur_rec_override   = {st_rec_override, 1'b0};
  assign cur_pend           = {st_pend, {PEND_W{1'b0}}};
  assign cur_pend_override  = {st_pend_override, 1'b0};
  assign cur_rec_read       = {st_rec_read, 1'b0};
  assign cur_dbe            = {st_dbe, 1'b0};
  assign cur_sbe            = {st_sbe, 1'b0};
  assign cur_ev_taken       = {st_ev_taken, 1'b0};

  // way compare against the operation whose read returns now
  generate
    for (g = 0; g < 2 * WAYS; g = g + 1) begin : gen_way
      wire [IDX_W-1:0] word = idx_rd_word[g*IDX_W+:IDX_W];
      assign idx_way_valid[g] = word[IDX_VALID];
      assign idx_hit_a[g]     = word[IDX_VALID] & (word[IDX_KEY+:KEY_W] == cur_op[ST_A_DATA*OP_W+OP_KEY_A+:KEY_W]);
      assign idx_hit_b[g]     = word[IDX_VALID] & (word[IDX_KEY+:KEY_W] == cur_op[ST_B_DATA*OP_W+OP_KEY_B+:KEY_W]);
    end
  endgenerate

  integer way_index;

  always @* begin
    idx_handle_a = {SUR_HANDLE_W{1'b0}};
    idx_place_a  = 3'd0;
    for (way_index = 0; way_index < 2 * WAYS; way_index = way_index + 1) begin
      idx_handle_a = idx_handle_a
                   | ({SUR_HANDLE_W{idx_hit_a[way_index]}}
                      & idx_rd_word[way_index*IDX_W + IDX_HANDLE +: SUR_HANDLE_W]);
      idx_place_a = idx_place_a | ({3{idx_hit_a[way_index]}} & way_index[2:0]);
    end
  end

  assign idx_found_a = |idx_hit_a;
  assign idx_found_b = |idx_hit_b;

  // records and pending words at P4, or at P0 for an event
  wire rd_order;
  wire rd_event;
  // The launch rule keeps the two reads apart.
  wire [SUR_OP_W-1:0] rd_kind = cur_kind[ST_REC_READ*SUR_OP_W+:SUR_OP_W];

  assign rd_order = cur_valid[ST_REC_READ] & cur_a_found[ST_REC_READ]
                               & ((rd_kind == SUR_OP_CANCEL) | (rd_kind == SUR_OP_REPLACE)
                                  | (rd_kind == SUR_OP_CTL_ORDER_READ));
  assign rd_event = op_valid_p0 & p0_event & p0_token_ok;

  assign rec_rd_en = rd_order | rd_event;
  assign rec_rd_addr = rd_order ? cur_a_handle[ST_REC_READ*SUR_HANDLE_W+:HANDLE_AW] : p0_rec_addr;

  // merge read data, then apply the commit at P11
  generate
    for (k = 0; k < ST_LAST; k = k + 1) begin : gen_stage
      wire [SUR_OP_W-1:0] kind = cur_kind[k*SUR_OP_W+:SUR_OP_W];
      wire is_new = cur_valid[k] & (kind == SUR_OP_NEW);
      wire is_replace = cur_valid[k] & (kind == SUR_OP_REPLACE);
      wire is_order = cur_valid[k] & ((kind == SUR_OP_NEW) | (kind == SUR_OP_CANCEL) | (kind == SUR_OP_REPLACE));
      wire is_keyed = is_order | (cur_valid[k] & (kind == SUR_OP_CTL_ORDER_RETIRE));
      wire is_clear = cur_valid[k] & (kind == SUR_OP_CTL_CLEAR) & (ctl_table_p0 == SUR_TID_INDEX);
      wire is_event = cur_valid[k] & reads_record(kind);
      wire a_data = (k == ST_A_DATA) & is_keyed;
      wire clear_data = (k == ST_A_DATA) & is_clear;
      wire [2*WAYS-1:0] clear_read = clear_sub ? {{WAYS{1'b1}}, {WAYS{1'b0}}} : {{WAYS{1'b0}}, {WAYS{1'b1}}};
      wire b_data = (k == ST_B_DATA) & is_replace;
      wire taken_data = ((k == ST_A_DATA) & is_new) | b_data;
      wire rec_data = cur_rec_read[k] & (((k == ST_REC_DATA) & ~is_event) | ((k == ST_EV_DATA) & is_event));
      wire rec_issue = ((k == ST_REC_READ) & rd_order) | ((k == ST_EV_READ) & rd_event);
      wire rec_stage = is_event ? (k == ST_EV_READ) : (k == ST_REC_READ);
      wire [2*WAYS-1:0] in_taken_override = cur_taken_override[k*2*WAYS+:2*WAYS];
      wire a_override = cur_a_override[k];
      wire b_override = cur_b_override[k];
      wire mrg_a_found;
      wire [SUR_HANDLE_W-1:0] mrg_a_handle;
      wire [2:0] mrg_a_place;
      wire mrg_b_found;
      wire [2*WAYS-1:0] mrg_taken;
      wire mrg_rec_override;
      wire mrg_pend_override;
      wire [SUR_ORD_W-1:0] mrg_rec;
      wire [PEND_W-1:0] mrg_pend;

      assign mrg_a_found = (a_data & ~a_override) ? idx_found_a : cur_a_found[k];
      assign mrg_a_handle = (a_data & ~a_override) ? idx_handle_a : cur_a_handle[k*SUR_HANDLE_W+:SUR_HANDLE_W];
      assign mrg_a_place = (a_data & ~a_override) ? idx_place_a : cur_a_place[k*3+:3];

      // An INDEX clear keeps the ways that read with a double-bit error, and
      // a later write to one of them leaves that way alone.
      assign nxt_clear_ways[k*2*WAYS+:2*WAYS] = (clear_data ? (idx_rd_double & clear_read)
                                                            : cur_clear_ways[k*2*WAYS+:2*WAYS])
                                              & ~nxt_taken_override[k*2*WAYS+:2*WAYS];
      assign mrg_b_found = (b_data & ~b_override) ? idx_found_b : cur_b_found[k];
      assign mrg_taken    = taken_data ? ((in_taken_override & cur_taken[k*2*WAYS +: 2*WAYS])
                                          | (~in_taken_override & idx_way_valid))
                                       : cur_taken[k*2*WAYS +: 2*WAYS];

      // Writes before the record read are in the table, so the read stage
      // drops whatever the handle matched earlier.
      assign mrg_rec_override = rec_stage ? 1'b0 : cur_rec_override[k];
      assign mrg_pend_override = rec_stage ? 1'b0 : cur_pend_override[k];
      assign mrg_rec = (rec_data & ~cur_rec_override[k]) ? rec_rd_data : cur_rec[k*SUR_ORD_W+:SUR_ORD_W];
      assign mrg_pend = (rec_data & ~cur_pend_override[k]) ? pend_rd_data : cur_pend[k*PEND_W+:PEND_W];

      assign nxt_rec_read[k] = rec_stage ? rec_issue : cur_rec_read[k];

      // A take of the handle from P4 on comes from an order that launched
      // after the report, so the report may have to give up (early report).
      assign nxt_ev_taken[k] = cur_ev_taken[k]
                             | ((k >= ST_EV_KEYS) & is_event & bus_take
                                & (bus_rec_handle == cur_a_handle[k*SUR_HANDLE_W+:SUR_HANDLE_W]));

      // A word written after its read is taken from the write, so a
      // double-bit error in what was read decides nothing.
      assign nxt_dbe[k] = cur_dbe[k] | (a_data & (|idx_rd_double)) | (b_data & (|idx_rd_double))
                        | (clear_data & (|(idx_rd_double & clear_read)))
                        | (rec_data & ((rec_rd_double & ~cur_rec_override[k]) | (pend_rd_double & ~cur_pend_override[k])));
      assign nxt_sbe[k] = cur_sbe[k] | (rec_data & (rec_rd_single | pend_rd_single))
                        | (a_data & (|idx_rd_single)) | (clear_data & (|(idx_rd_single & clear_read)));

      sur_wot_snoop #(
          .SET_W (SET_W),
          .KEY_W (KEY_W),
          .PEND_W(PEND_W)
      ) u_snoop (
          .track_a           (is_keyed),
          .track_b           (is_replace),
          .track_bucket      (is_new | is_replace | is_clear),
          .key_a             (cur_op[k*OP_W+OP_KEY_A+:KEY_W]),
          .key_b             (cur_op[k*OP_W+OP_KEY_B+:KEY_W]),
          .set0              (cur_op[k*OP_W+OP_SET0+:SET_W]),
          .set1              (cur_op[k*OP_W+OP_SET1+:SET_W]),
          .bus_idx_we        (bus_idx_we),
          .bus_idx_insert    (bus_idx_insert),
          .bus_idx_sub       (bus_idx_sub),
          .bus_idx_way       (bus_idx_way),
          .bus_idx_ways      (bus_idx_ways),
          .bus_idx_clear     (bus_idx_clear),
          .bus_idx_set       (bus_idx_set),
          .bus_idx_key       (bus_idx_key),
          .bus_idx_handle    (bus_idx_handle),
          .bus_rec_we        (bus_rec_we),
          .bus_rec_handle    (bus_rec_handle),
          .bus_rec_data      (bus_rec_data),
          .bus_pend_we       (bus_pend_we),
          .bus_pend_handle   (bus_pend_handle),
          .bus_pend_data     (bus_pend_data),
          .in_a_found        (mrg_a_found),
          .in_a_handle       (mrg_a_handle),
          .in_a_place        (mrg_a_place),
          .in_a_override     (a_override),
          .in_b_found        (mrg_b_found),
          .in_b_override     (b_override),
          .in_taken          (mrg_taken),
          .in_taken_override (in_taken_override),
          .in_rec            (mrg_rec),
          .in_rec_override   (mrg_rec_override),
          .in_pend           (mrg_pend),
          .in_pend_override  (mrg_pend_override),
          .out_a_found       (nxt_a_found[k]),
          .out_a_handle      (nxt_a_handle[k*SUR_HANDLE_W+:SUR_HANDLE_W]),
          .out_a_place       (nxt_a_place[k*3+:3]),
          .out_a_override    (nxt_a_override[k]),
          .out_b_found       (nxt_b_found[k]),
          .out_b_override    (nxt_b_override[k]),
          .out_taken         (nxt_taken[k*2*WAYS+:2*WAYS]),
          .out_taken_override(nxt_taken_override[k*2*WAYS+:2*WAYS]),
          .out_rec           (nxt_rec[k*SUR_ORD_W+:SUR_ORD_W]),
          .out_rec_override  (nxt_rec_override[k]),
          .out_pend          (nxt_pend[k*PEND_W+:PEND_W]),
          .out_pend_override (nxt_pend_override[k])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_valid <= {ST_LAST{1'b0}};
      st_kind  <= {ST_LAST * SUR_OP_W{1'b0}};
    end else begin
      st_valid <= cur_valid[ST_LAST-1:0];
      st_kind  <= cur_kind[ST_LAST*SUR_OP_W-1:0];
    end
  end

  always @(posedge clk) begin
    st_op             <= cur_op[ST_LAST*OP_W-1:0];
    st_a_found        <= nxt_a_found;
    st_a_handle       <= nxt_a_handle;
    st_a_place        <= nxt_a_place;
    st_clear_ways     <= nxt_clear_ways;
    st_a_override     <= nxt_a_override;
    st_b_found        <= nxt_b_found;
    st_b_override     <= nxt_b_override;
    st_taken          <= nxt_taken;
    st_taken_override <= nxt_taken_override;
    st_rec            <= nxt_rec;
    st_rec_override   <= nxt_rec_override;
    st_pend           <= nxt_pend;
    st_pend_override  <= nxt_pend_override;
    st_rec_read       <= nxt_rec_read;
    st_dbe            <= nxt_dbe;
    st_sbe            <= nxt_sbe;
    st_ev_taken       <= nxt_ev_taken;
  end

endmodule
