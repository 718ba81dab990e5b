// One stage's view of the working-order table, updated by the commit at P11
//
// An operation keeps what it learned about its keys, its insert buckets and
// its record, and applies the writes of every later commit on top. Each hit
// also sets an override flag, so that a table word read before the write
// lands never replaces the newer value when it arrives.
module sur_wot_snoop (
  track_a,
  track_b,
  track_bucket,
  key_a,
  key_b,
  set0,
  set1,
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
  in_a_found,
  in_a_handle,
  in_a_place,
  in_a_override,
  in_b_found,
  in_b_override,
  in_taken,
  in_taken_override,
  in_rec,
  in_rec_override,
  in_pend,
  in_pend_override,
  out_a_found,
  out_a_handle,
  out_a_place,
  out_a_override,
  out_b_found,
  out_b_override,
  out_taken,
  out_taken_override,
  out_rec,
  out_rec_override,
  out_pend,
  out_pend_override
);

  `include "sur_defs.vh"

  parameter SET_W = 13;
  parameter KEY_W = 68;
  parameter PEND_W = 17;

  localparam WAYS = SUR_INDEX_WAYS;

  input track_a;
  input track_b;
  input track_bucket;
  input [KEY_W-1:0] key_a;
  input [KEY_W-1:0] key_b;
  input [SET_W-1:0] set0;
  input [SET_W-1:0] set1;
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
  input in_a_found;
  input [SUR_HANDLE_W-1:0] in_a_handle;
  input [2:0] in_a_place;
  input in_a_override;
  input in_b_found;
  input in_b_override;
  input [2*WAYS-1:0] in_taken;
  input [2*WAYS-1:0] in_taken_override;
  input [SUR_ORD_W-1:0] in_rec;
  input in_rec_override;
  input [PEND_W-1:0] in_pend;
  input in_pend_override;
  output out_a_found;
  output [SUR_HANDLE_W-1:0] out_a_handle;
  output [2:0] out_a_place;
  output out_a_override;
  output out_b_found;
  output out_b_override;
  output [2*WAYS-1:0] out_taken;
  output [2*WAYS-1:0] out_taken_override;
  output [SUR_ORD_W-1:0] out_rec;
  output out_rec_override;
  output [PEND_W-1:0] out_pend;
  output out_pend_override;

  wire              hit_a;
  wire              moved;
  wire              hit_b;
  wire              hit_rec;
  wire              hit_pend;
  wire [       1:0] hit_set;
  wire [2*WAYS-1:0] hit_way;

  // key matches, none for a clear, whose key field means nothing
  assign hit_a      = bus_idx_we & ~bus_idx_clear & track_a & (bus_idx_key == key_a);
  assign hit_b      = bus_idx_we & ~bus_idx_clear & track_b & (bus_idx_key == key_b);

  // An insert of key A brings its own fresh record and an empty pending word.
  assign moved      = hit_a & bus_idx_insert;

  // record and pending word of the handle held so far
  assign hit_rec    = bus_rec_we & (bus_rec_handle == in_a_handle);
  assign hit_pend   = bus_pend_we & (bus_pend_handle == in_a_handle);

  // way claims and releases in the two insert buckets
  assign hit_set[0] = bus_idx_we & track_bucket & ~bus_idx_sub & (bus_idx_set == set0);
  assign hit_set[1] = bus_idx_we & track_bucket & bus_idx_sub & (bus_idx_set == set1);

  genvar g;
  generate
    for (g = 0; g < 2 * WAYS; g = g + 1) begin : gen_way
      localparam WAY = g % WAYS;
      assign hit_way[g] = hit_set[g/WAYS] & bus_idx_ways[WAY];
    end
  endgenerate

  assign out_a_found        = hit_a ? bus_idx_insert : in_a_found;
  assign out_a_handle       = hit_a ? bus_idx_handle : in_a_handle;
  assign out_a_place        = hit_a ? {bus_idx_sub, bus_idx_way} : in_a_place;
  assign out_a_override     = in_a_override | hit_a;

  assign out_b_found        = hit_b ? bus_idx_insert : in_b_found;
  assign out_b_override     = in_b_override | hit_b;

  // an INDEX clear leaves its ways taken, a close or retire frees its way
  assign out_taken          = (hit_way & {2 * WAYS{bus_idx_insert | bus_idx_clear}}) | (~hit_way & in_taken);
  assign out_taken_override = in_taken_override | hit_way;

  assign out_rec            = (moved | hit_rec) ? bus_rec_data : in_rec;
  assign out_rec_override   = in_rec_override | moved | hit_rec;

  assign out_pend           = moved ? {PEND_W{1'b0}} : (hit_pend ? bus_pend_data : in_pend);
  assign out_pend_override  = in_pend_override | moved | hit_pend;

endmodule
