// ECC report merge: one waiting report per source, doubles sent first
//
// Every table can report one error per cycle, and the unit sends one report
// per cycle. Each source parks its report in a slot of its own. A waiting
// double is never replaced by a single, and doubles are granted ahead of
// singles, lowest source first.
module sur_wot_errq (
  clk,
  rst_n,
  src_valid,
  src_double,
  src_table,
  src_addr,
  ecc_valid,
  ecc_double,
  ecc_table,
  ecc_addr
);

  `include "sur_defs.vh"

  parameter SOURCES = 10;

  input clk;
  input rst_n;
  input [SOURCES-1:0] src_valid;
  input [SOURCES-1:0] src_double;
  input [SOURCES*SUR_TID_W-1:0] src_table;
  input [SOURCES*16-1:0] src_addr;
  output ecc_valid;
  output ecc_double;
  output [SUR_TID_W-1:0] ecc_table;
  output [15:0] ecc_addr;

  reg     [          SOURCES-1:0] slot_valid;
  reg     [          SOURCES-1:0] slot_double;
  reg     [SOURCES*SUR_TID_W-1:0] slot_table;
  reg     [       SOURCES*16-1:0] slot_addr;
  reg     [          SOURCES-1:0] grant;
  reg                             ecc_valid_q;
  reg                             ecc_double_q;
  reg     [        SUR_TID_W-1:0] ecc_table_q;
  reg     [                 15:0] ecc_addr_q;
  reg     [        SUR_TID_W-1:0] grant_table;
  reg     [                 15:0] grant_addr;
  wire    [          SOURCES-1:0] waiting_double;
  wire    [          SOURCES-1:0] keep;
  wire    [          SOURCES-1:0] take;

  integer                         s;

  // grant: lowest waiting double, else lowest waiting single
  assign waiting_double = slot_valid & slot_double;

  always @* begin
    grant = {SOURCES{1'b0}};
    for (s = SOURCES - 1; s >= 0; s = s - 1) begin
      if (slot_valid[s] && (slot_double[s] || waiting_double == {SOURCES{1'b0}})) begin
        grant    = {SOURCES{1'b0}};
        grant[s] = 1'b1;
      end
    end
  end

  always @* begin
    grant_table = {SUR_TID_W{1'b0}};
    grant_addr  = 16'd0;
    for (s = 0; s < SOURCES; s = s + 1) begin
      if (grant[s]) begin
        grant_table = slot_table[s*SUR_TID_W+:SUR_TID_W];
        grant_addr  = slot_addr[s*16+:16];
      end
    end
  end

  // a new single never displaces a double still waiting
  assign keep = slot_valid & ~grant & slot_double & ~src_double;
  assign take = src_valid & ~keep;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid  <= {SOURCES{1'b0}};
      slot_double <= {SOURCES{1'b0}};
    end else begin
      slot_valid  <= (slot_valid & ~grant) | src_valid;
      slot_double <= (take & src_double) | (~take & slot_double);
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < SOURCES; s = s + 1) begin
      if (take[s]) begin
        slot_table[s*SUR_TID_W+:SUR_TID_W] <= src_table[s*SUR_TID_W+:SUR_TID_W];
        slot_addr[s*16+:16]                <= src_addr[s*16+:16];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_valid_q  <= 1'b0;
      ecc_double_q <= 1'b0;
      ecc_table_q  <= {SUR_TID_W{1'b0}};
      ecc_addr_q   <= 16'd0;
    end else begin
      ecc_valid_q  <= |grant;
      ecc_double_q <= |(grant & slot_double);
      ecc_table_q  <= grant_table;
      ecc_addr_q   <= grant_addr;
    end
  end

  assign ecc_valid  = ecc_valid_q;
  assign ecc_double = ecc_double_q;
  assign ecc_table  = ecc_table_q;
  assign ecc_addr   = ecc_addr_q;

endmodule
