// Execution-ID filter
//
// One sur_tbl set per fold of the execution ID, four ways and a round-robin
// pointer. An execution report reads its set at P0, and from the data at P3 on
// every stage takes the P11 write of its set, so the view at P9 holds every
// insert of the reports ahead of it. The report at P10 commits one cycle too
// late for that, so we give the hit with and without its insert. An EXECID
// clear reads nothing and writes an empty set at P11 through the same path.
module sur_wot_xid #(
    parameter SETS = 2048
) (
  clk,
  rst_n,
  op_valid_p0,
  op_kind_p0,
  op_desc_p0,
  ctl_table_p0,
  ctl_addr_p0,
  vdt_commit_p11,
  scrub_en,
  scrub_hold,
  scrub_lap,
  xid_hit_p9,
  xid_dbe_p9,
  xid_stall,
  xid_init_done,
  xid_ecc_valid,
  xid_ecc_double,
  xid_ecc_addr,
  xid_ecc_scrub
);

  `include "sur_defs.vh"

  input clk;
  input rst_n;
  input op_valid_p0;
  input [SUR_OP_W-1:0] op_kind_p0;
  // Only the execution ID is used.
  /* verilator lint_off UNUSEDSIGNAL */
  input [SUR_DESC_KEEP_W-1:0] op_desc_p0;
  /* verilator lint_on UNUSEDSIGNAL */
  input [SUR_TID_W-1:0] ctl_table_p0;
  input [15:0] ctl_addr_p0;
  input vdt_commit_p11;
  input scrub_en;
  input scrub_hold;
  output scrub_lap;
  output [1:0] xid_hit_p9;
  output xid_dbe_p9;
  output xid_stall;
  output xid_init_done;
  output xid_ecc_valid;
  output xid_ecc_double;
  output [15:0] xid_ecc_addr;
  output xid_ecc_scrub;

  localparam AW = $clog2(SETS);
  localparam WAY_BITS = 2;
  localparam DATA_STAGE = SUR_P_RD_EXECID + SUR_TBL_RD_LAT;
  localparam CHECK_STAGE = SUR_P_FORWARD;
  localparam HISTORY = SUR_TBL_RD_LAT;
  localparam ID_CHUNKS = (SUR_EXECID_W + AW - 1) / AW;
  localparam CHECK_W = 8 * ((SUR_XID_W + 63) / 64);

  localparam [31:0] SETS_WORD = SETS;
  localparam [16:0] SET_LIMIT = SETS_WORD[16:0];

  // stage record from P1 to P11
  localparam R_REPORT = 0;
  localparam R_CLEAR = 1;
  localparam R_SET = 2;
  localparam R_ID = R_SET + AW;
  localparam REC_W = R_ID + SUR_EXECID_W;

  function inserts;
    input [SUR_OP_W-1:0] kind;
    begin
      case (kind)
        SUR_OP_EV_ACK, SUR_OP_EV_FILL, SUR_OP_EV_CANCEL_ACK, SUR_OP_EV_REPL_CLOSE, SUR_OP_EV_REPL_REJECT,
        SUR_OP_EV_CANCEL_REJ, SUR_OP_EV_EXCH_REJECT, SUR_OP_EV_UNSOL_CANCEL:
        inserts = 1'b1;
        default: inserts = 1'b0;
      endcase
    end
  endfunction

  function holds;
    input [SUR_XID_W-1:0] set_word;
    input [SUR_EXECID_W-1:0] id;
    integer w;
    begin
      holds = 1'b0;
      for (w = 0; w < SUR_EXECID_WAYS; w = w + 1) begin
        if (set_word[w*SUR_XID_WAY_W+SUR_XID_VALID] && set_word[w*SUR_XID_WAY_W+SUR_XID_ID+:SUR_EXECID_W] == id)
          holds = 1'b1;
      end
    end
  endfunction

  // The ID goes into the way under the pointer, and the pointer moves on.
  function [SUR_XID_W-1:0] insert;
    input [SUR_XID_W-1:0] set_word;
    input [SUR_EXECID_W-1:0] id;
    reg [WAY_BITS-1:0] way;
    integer w;
    begin
      insert = set_word;
      way    = set_word[SUR_XID_NEXT+:WAY_BITS];
      for (w = 0; w < SUR_EXECID_WAYS; w = w + 1) begin
        if (way == w[WAY_BITS-1:0]) begin
          insert[w*SUR_XID_WAY_W+SUR_XID_VALID]            = 1'b1;
          insert[w*SUR_XID_WAY_W+SUR_XID_ID+:SUR_EXECID_W] = id;
        end
      end
      insert[SUR_XID_NEXT+:WAY_BITS] = way + 1'b1;
    end
  endfunction

  integer                    i;

  // P0 decode
  wire                       report_p0;
  wire                       clear_kind_p0;
  wire                       clear_p0;
  wire    [SUR_EXECID_W-1:0] id_p0;
  wire    [          AW-1:0] set_p0;
  reg     [          AW-1:0] fold_p0;
  reg     [ID_CHUNKS*AW-1:0] id_padded_p0;
  integer                    chunk;

  // pipeline
  reg     [       REC_W-1:0] rec_q                 [           1:SUR_P_COMMIT];
  reg     [   SUR_XID_W-1:0] view_q                [DATA_STAGE+1:SUR_P_COMMIT];
  reg                        dbe_q                 [ DATA_STAGE+1:CHECK_STAGE];
  reg     [   SUR_XID_W-1:0] written_q;

  // table ports
  wire                       table_rd_en;
  wire                       unused_rd_valid;
  wire    [   SUR_XID_W-1:0] table_rd_data;
  wire                       unused_rd_single;
  wire                       table_rd_double;
  wire                       table_wr_en;
  wire    [          AW-1:0] table_wr_addr;
  wire    [   SUR_XID_W-1:0] table_wr_data;
  wire                       table_err_valid;
  wire    [          AW-1:0] table_err_addr;
  wire                       table_err_double;
  wire    [     CHECK_W-1:0] unused_err_syndrome;
  wire                       unused_scrub_valid;
  wire                       unused_scrub_ready;
  wire    [          AW-1:0] unused_scrub_addr;
  wire                       unused_scrub_single;
  wire                       unused_scrub_double;
  wire    [     CHECK_W-1:0] unused_scrub_syndrome;

  // writes issued while the read is in flight, newest first
  reg                        hist_valid_q          [              0:HISTORY-1];
  reg     [          AW-1:0] hist_set_q            [              0:HISTORY-1];
  reg     [   SUR_XID_W-1:0] hist_word_q           [              0:HISTORY-1];

  // views with the write of this cycle
  reg     [   SUR_XID_W-1:0] merged3;
  reg                        replaced3;
  wire    [   SUR_XID_W-1:0] view_now              [DATA_STAGE:SUR_P_COMMIT-1];
  wire                       dbe_now               [   DATA_STAGE:CHECK_STAGE];
  wire                       write_hits            [DATA_STAGE:SUR_P_COMMIT-1];

  // P9 checks
  wire    [       REC_W-1:0] rec9;
  wire    [       REC_W-1:0] rec10;
  wire                       held9;
  wire                       written9;
  wire                       held_taken9;
  wire                       written_taken9;
  wire                       hit_base9;
  wire                       hit_next9;
  wire                       hit_taken9;
  wire                       same_set9;
  wire                       cleared9;

  // P0
  assign report_p0   = op_valid_p0 & inserts(op_kind_p0);
  assign id_p0       = op_desc_p0[SUR_E_EXEC_ID+:SUR_EXECID_W];
  assign table_rd_en = report_p0;

  // the set is the XOR of the AW-bit chunks of the execution ID
  always @* begin
    id_padded_p0                   = {ID_CHUNKS * AW{1'b0}};
    id_padded_p0[SUR_EXECID_W-1:0] = id_p0;
    fold_p0                        = {AW{1'b0}};
    for (chunk = 0; chunk < ID_CHUNKS; chunk = chunk + 1) fold_p0 = fold_p0 ^ id_padded_p0[chunk*AW+:AW];
  end

  // A clear beyond the configured sets changes nothing.
  assign clear_kind_p0 = op_valid_p0 & (op_kind_p0 == SUR_OP_CTL_CLEAR) & (ctl_table_p0 == SUR_TID_EXECID);
  assign clear_p0      = clear_kind_p0 & ({1'b0, ctl_addr_p0} < SET_LIMIT);
  assign set_p0        = clear_p0 ? ctl_addr_p0[AW-1:0] : fold_p0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 1; i <= SUR_P_COMMIT; i = i + 1) begin
        rec_q[i] <= {REC_W{1'b0}};
      end
    end else begin
      rec_q[1] <= {id_p0, set_p0, clear_p0, report_p0};
      for (i = 2; i <= SUR_P_COMMIT; i = i + 1) begin
        rec_q[i] <= rec_q[i-1];
      end
    end
  end

  // P3 merge, newest write last
  always @* begin
    merged3   = table_rd_data;
    replaced3 = 1'b0;
    for (i = HISTORY - 1; i >= 0; i = i - 1) begin
      if (hist_valid_q[i] && hist_set_q[i] == rec_q[DATA_STAGE][R_SET+:AW]) begin
        merged3   = hist_word_q[i];
        replaced3 = 1'b1;
      end
    end
  end

  // Each stage from P3 takes the write of its set issued in its cycle.
  genvar s;
  generate
    for (s = DATA_STAGE; s < SUR_P_COMMIT; s = s + 1) begin : gen_view
      assign write_hits[s] = table_wr_en & (table_wr_addr == rec_q[s][R_SET+:AW]);
      if (s == DATA_STAGE) begin : gen_read
        assign view_now[s] = write_hits[s] ? table_wr_data : merged3;
      end else begin : gen_held
        assign view_now[s] = write_hits[s] ? table_wr_data : view_q[s];
      end
    end

    for (s = DATA_STAGE; s <= CHECK_STAGE; s = s + 1) begin : gen_dbe
      if (s == DATA_STAGE) begin : gen_read
        assign dbe_now[s] = table_rd_double & ~replaced3 & ~write_hits[s];
      end else begin : gen_held
        assign dbe_now[s] = dbe_q[s] & ~write_hits[s];
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = DATA_STAGE + 1; i <= SUR_P_COMMIT; i = i + 1) begin
        view_q[i] <= {SUR_XID_W{1'b0}};
      end
      for (i = DATA_STAGE + 1; i <= CHECK_STAGE; i = i + 1) begin
        dbe_q[i] <= 1'b0;
      end
      written_q <= {SUR_XID_W{1'b0}};
    end else begin
      for (i = DATA_STAGE + 1; i <= SUR_P_COMMIT; i = i + 1) begin
        view_q[i] <= view_now[i-1];
      end
      for (i = DATA_STAGE + 1; i <= CHECK_STAGE; i = i + 1) begin
        dbe_q[i] <= dbe_now[i-1];
      end
      if (rec_q[SUR_P_DECIDE][R_CLEAR]) written_q <= {SUR_XID_W{1'b0}};
      else written_q <= insert(view_now[SUR_P_DECIDE], rec_q[SUR_P_DECIDE][R_ID+:SUR_EXECID_W]);
    end
  end

  // P9 hit as the view stands and with the insert of the report at P10
  assign rec9           = rec_q[CHECK_STAGE];
  assign rec10          = rec_q[SUR_P_DECIDE];
  assign same_set9      = rec10[R_REPORT] & (rec10[R_SET+:AW] == rec9[R_SET+:AW]);
  assign cleared9       = rec10[R_CLEAR] & (rec10[R_SET+:AW] == rec9[R_SET+:AW]);

  // Both candidate views are registers, so we compare each and let the late
  // commit at P11 pick the result.
  assign held9          = holds(view_q[CHECK_STAGE], rec9[R_ID+:SUR_EXECID_W]);
  assign written9       = holds(written_q, rec9[R_ID+:SUR_EXECID_W]);
  assign held_taken9    = holds(insert(view_q[CHECK_STAGE], rec10[R_ID+:SUR_EXECID_W]), rec9[R_ID+:SUR_EXECID_W]);
  assign written_taken9 = holds(insert(written_q, rec10[R_ID+:SUR_EXECID_W]), rec9[R_ID+:SUR_EXECID_W]);
  assign hit_base9      = write_hits[CHECK_STAGE] ? written9 : held9;
  assign hit_next9      = !same_set9 ? hit_base9 : write_hits[CHECK_STAGE] ? written_taken9 : held_taken9;
  assign hit_taken9     = hit_next9 & ~cleared9;

  assign xid_hit_p9     = {hit_taken9 & rec9[R_REPORT], hit_base9 & rec9[R_REPORT]};
  assign xid_dbe_p9     = dbe_now[CHECK_STAGE] & rec9[R_REPORT];

  // P11 write
  assign table_wr_en    = vdt_commit_p11 & (rec_q[SUR_P_COMMIT][R_REPORT] | rec_q[SUR_P_COMMIT][R_CLEAR]);
  assign table_wr_addr  = rec_q[SUR_P_COMMIT][R_SET+:AW];
  assign table_wr_data  = written_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < HISTORY; i = i + 1) begin
        hist_valid_q[i] <= 1'b0;
        hist_set_q[i]   <= {AW{1'b0}};
        hist_word_q[i]  <= {SUR_XID_W{1'b0}};
      end
    end else begin
      hist_valid_q[0] <= table_wr_en;
      hist_set_q[0]   <= table_wr_addr;
      hist_word_q[0]  <= table_wr_data;
      for (i = 1; i < HISTORY; i = i + 1) begin
        hist_valid_q[i] <= hist_valid_q[i-1];
        hist_set_q[i]   <= hist_set_q[i-1];
        hist_word_q[i]  <= hist_word_q[i-1];
      end
    end
  end

  sur_tbl #(
      .DEPTH      (SETS),
      .DATA_W     (SUR_XID_W),
      .BUF_DEPTH  (SUR_TBL_BUF),
      .LATE_WRITES(SUR_TBL_LATE),
      .SCRUB_ALONE(1)
  ) u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_en            (table_rd_en),
      .rd_addr          (fold_p0),
      .rd_valid         (unused_rd_valid),
      .rd_data          (table_rd_data),
      .rd_single        (unused_rd_single),
      .rd_double        (table_rd_double),
      .wr_en            (table_wr_en),
      .wr_addr          (table_wr_addr),
      .wr_data          (table_wr_data),
      .scrub_en         (scrub_en),
      .scrub_hold       (scrub_hold),
      .scrub_lap        (scrub_lap),
      .scrub_ready      (unused_scrub_ready),
      .scrub_valid      (unused_scrub_valid),
      .scrub_result_addr(unused_scrub_addr),
      .scrub_single     (unused_scrub_single),
      .scrub_double     (unused_scrub_double),
      .scrub_syndrome   (unused_scrub_syndrome),
      .err_valid        (table_err_valid),
      .err_addr         (table_err_addr),
      .err_double       (table_err_double),
      .err_syndrome     (unused_err_syndrome),
      .err_scrub        (xid_ecc_scrub),
      .stall_req        (xid_stall),
      .init_done        (xid_init_done)
  );

  assign xid_ecc_valid  = table_err_valid;
  assign xid_ecc_double = table_err_double;
  assign xid_ecc_addr   = {{(16 - AW) {1'b0}}, table_err_addr};

endmodule
