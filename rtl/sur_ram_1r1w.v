// One-read one-write RAM tiled onto ASAP7 fakeregfile macros
//
// We pick the regfile kind that covers the array in the least placed area.
// The upper address bits pick a row of macros on each port, and the read row,
// held in a register, steers the read data in the cycle after the read. A
// read of the word written in the same cycle returns undefined data.
module sur_ram_1r1w (
  clk,
  wen,
  waddr,
  wdata,
  ren,
  raddr,
  rdata
);

  parameter DEPTH = 64;
  parameter WIDTH = 64;

  localparam AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // macro kinds
  localparam KIND_128X64 = 0;
  localparam KIND_64X64 = 1;
  localparam KIND_32X46 = 2;
  localparam KINDS = 3;

  input clk;
  input wen;
  input [AW-1:0] waddr;
  input [WIDTH-1:0] wdata;
  input ren;
  input [AW-1:0] raddr;
  output [WIDTH-1:0] rdata;

  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        KIND_64X64: kind_depth = 64;
        KIND_32X46: kind_depth = 32;
        default:    kind_depth = 128;
      endcase
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      if (kind == KIND_32X46) kind_width = 46;
      else kind_width = 64;
    end
  endfunction

  // footprint in um2, LEF outline plus the 2 um placement halo on every side
  function integer kind_area;
    input integer kind;
    begin
      case (kind)
        KIND_64X64: kind_area = 396;
        KIND_32X46: kind_area = 210;
        default:    kind_area = 465;
      endcase
    end
  endfunction

  function integer tiled_area;
    input integer kind;
    begin
      tiled_area = ((DEPTH + kind_depth(kind) - 1) / kind_depth(kind)) *
          ((WIDTH + kind_width(kind) - 1) / kind_width(kind)) * kind_area(kind);
    end
  endfunction

  function integer best_kind;
    input integer kinds;
    integer kind;
    begin
      best_kind = KIND_128X64;
      for (kind = 0; kind < kinds; kind = kind + 1) if (tiled_area(kind) < tiled_area(best_kind)) best_kind = kind;
    end
  endfunction

  localparam KIND = best_kind(KINDS);
  localparam MACRO_DEPTH = kind_depth(KIND);
  localparam MACRO_WIDTH = kind_width(KIND);
  localparam MACRO_AW = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam PADDED_W = COLUMNS * MACRO_WIDTH;

  wire [MACRO_AW-1:0] macro_waddr;
  wire [MACRO_AW-1:0] macro_raddr;
  wire [ROWS-1:0] write_row_hit;
  wire [ROWS-1:0] read_row_hit;
  wire [PADDED_W-1:0] wdata_padded;
  wire [PADDED_W-1:0] write_mask;
  wire [ROWS*WIDTH-1:0] row_rdata;

  genvar row;
  genvar column;

  assign write_mask = {PADDED_W{1'b1}};

  generate
    // address split
    if (AW > MACRO_AW) begin : upper
      assign macro_waddr = waddr[MACRO_AW-1:0];
      assign macro_raddr = raddr[MACRO_AW-1:0];
      for (row = 0; row < ROWS; row = row + 1) begin : row_ids
        localparam [AW-MACRO_AW-1:0] ROW_ID = row;
        assign write_row_hit[row] = (waddr[AW-1:MACRO_AW] == ROW_ID);
        assign read_row_hit[row]  = (raddr[AW-1:MACRO_AW] == ROW_ID);
      end
    end else if (AW < MACRO_AW) begin : extend
      assign macro_waddr   = {{(MACRO_AW - AW) {1'b0}}, waddr};
      assign macro_raddr   = {{(MACRO_AW - AW) {1'b0}}, raddr};
      assign write_row_hit = 1'b1;
      assign read_row_hit  = 1'b1;
    end else begin : exact
      assign macro_waddr   = waddr;
      assign macro_raddr   = raddr;
      assign write_row_hit = 1'b1;
      assign read_row_hit  = 1'b1;
    end

    if (PADDED_W > WIDTH) begin : pad
      assign wdata_padded = {{(PADDED_W - WIDTH) {1'b0}}, wdata};
    end else begin : no_pad
      assign wdata_padded = wdata;
    end

    // macro array
    for (row = 0; row < ROWS; row = row + 1) begin : rows
      wire macro_wen;
      wire macro_ren;
      // The padding bits of the last column are written as zeros and never read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PADDED_W-1:0] row_padded;
      /* verilator lint_on UNUSEDSIGNAL */

      assign macro_wen                   = wen & write_row_hit[row];
      assign macro_ren                   = ren & read_row_hit[row];
      assign row_rdata[WIDTH*row+:WIDTH] = row_padded[WIDTH-1:0];

      for (column = 0; column < COLUMNS; column = column + 1) begin : columns
        if (KIND == KIND_64X64) begin : macro
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (macro_ren),
              .wen_in   (macro_wen),
              .raddr_in (macro_raddr),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_padded[MACRO_WIDTH*column+:MACRO_WIDTH]),
              .wmask_in (write_mask[MACRO_WIDTH*column+:MACRO_WIDTH]),
              .rdata_out(row_padded[MACRO_WIDTH*column+:MACRO_WIDTH])
          );
        end else if (KIND == KIND_32X46) begin : macro
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (macro_ren),
              .wen_in   (macro_wen),
              .raddr_in (macro_raddr),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_padded[MACRO_WIDTH*column+:MACRO_WIDTH]),
              .wmask_in (write_mask[MACRO_WIDTH*column+:MACRO_WIDTH]),
              .rdata_out(row_padded[MACRO_WIDTH*column+:MACRO_WIDTH])
          );
        end else begin : macro
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (macro_ren),
              .wen_in   (macro_wen),
              .raddr_in (macro_raddr),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_padded[MACRO_WIDTH*column+:MACRO_WIDTH]),
              .wmask_in (write_mask[MACRO_WIDTH*column+:MACRO_WIDTH]),
              .rdata_out(row_padded[MACRO_WIDTH*column+:MACRO_WIDTH])
          );
        end
      end
    end

    // read row select
    if (ROWS > 1) begin : select
      reg [ROWS-1:0] row_select;
      reg [WIDTH-1:0] rdata_merged;
      integer row_index;

      always @(posedge clk) begin
        if (ren) row_select <= read_row_hit;
      end

      always @* begin
        rdata_merged = {WIDTH{1'b0}};
        for (row_index = 0; row_index < ROWS; row_index = row_index + 1)
        rdata_merged = rdata_merged | (row_rdata[WIDTH*row_index+:WIDTH] & {WIDTH{row_select[row_index]}});
      end

      assign rdata = rdata_merged;
    end else begin : single_row
      assign rdata = row_rdata;
    end
  endgenerate

endmodule
