// Single-port RAM that every table sits on
//
// Arrays of up to 4,096 bits are flops. Larger arrays are tiled onto one kind
// of ASAP7 fakeram macro, the kind that covers the array in the least placed
// area. The upper address bits pick a row of macros, and the row of the last
// read, held in a register, steers the read data. Read data appears in the
// cycle after a read and is undefined after a write. With REG_PINS the enable,
// write, address and write data are registered first, with an enable, write
// and address register for each row of macros, so every macro pin is driven
// by a flop and read data appears two cycles after the read.
module sur_ram_sp (
  clk,
  en,
  we,
  addr,
  wdata,
  rdata
);

  parameter DEPTH = 256;
  parameter WIDTH = 64;
  parameter REG_PINS = 0;

  localparam AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam FLOP_BITS = 4096;
  localparam USE_FLOPS = (DEPTH * WIDTH <= FLOP_BITS);

  // macro kinds
  localparam KIND_256X256 = 0;
  localparam KIND_2048X39 = 1;
  localparam KIND_256X32 = 2;
  localparam KIND_256X64 = 3;
  localparam KIND_256X128 = 4;
  localparam KINDS = 5;

  input clk;
  input en;
  input we;
  input [AW-1:0] addr;
  input [WIDTH-1:0] wdata;
  output [WIDTH-1:0] rdata;

  function integer kind_depth;
    input integer kind;
    begin
      if (kind == KIND_2048X39) kind_depth = 2048;
      else kind_depth = 256;
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        KIND_2048X39: kind_width = 39;
        KIND_256X32:  kind_width = 32;
        KIND_256X64:  kind_width = 64;
        KIND_256X128: kind_width = 128;
        default:      kind_width = 256;
      endcase
    end
  endfunction

  // Footprint in um2 from the LEF outline plus the 2 um placement halo on
  // every side. The halo makes many small macros cost more than a few large
  // ones that pad a little more.
  function integer kind_area;
    input integer kind;
    begin
      case (kind)
        KIND_2048X39: kind_area = 4151;
        KIND_256X32:  kind_area = 569;
        KIND_256X64:  kind_area = 953;
        KIND_256X128: kind_area = 1823;
        default:      kind_area = 3278;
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
      best_kind = KIND_256X256;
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

`ifndef SYNTHESIS
  // Error injection for testbenches. A call is queued here, and each array
  // applies the flips that fall in its own words and bits before the caller
  // next waits, so up to 64 calls may be made in one time step.
  localparam INJECT_SLOT_W = 6;
  localparam INJECT_SLOTS = 1 << INJECT_SLOT_W;
  localparam MACRO_BW = $clog2(MACRO_WIDTH);

  integer inject_total;
  integer inject_address[0:INJECT_SLOTS-1];
  integer inject_bit_a  [0:INJECT_SLOTS-1];
  integer inject_bit_b  [0:INJECT_SLOTS-1];

  initial inject_total = 0;

  task inject;
    input integer address;
    input integer bit_a;
    input integer bit_b;
    reg [INJECT_SLOT_W-1:0] slot;
    begin
      if (address < 0 || address >= DEPTH || bit_a < 0 || bit_a >= WIDTH || bit_b >= WIDTH || bit_b == bit_a) begin
        // A bad call is a testbench fault, so the run stops here.
        $display("ERROR: %m: inject(%0d, %0d, %0d) is outside the %0d x %0d array", address, bit_a, bit_b, DEPTH,
                 WIDTH);
        $finish;
      end else begin
        slot                 = inject_total[INJECT_SLOT_W-1:0];
        inject_address[slot] = address;
        inject_bit_a[slot]   = bit_a;
        inject_bit_b[slot]   = bit_b;
        inject_total         = inject_total + 1;
      end
    end
  endtask

  // Read-back for testbenches: the word an array holds at an address once the
  // write at its pins, if any, is done. Each array that holds part of the word
  // fills it in before the task returns, and one call runs at a time.
  localparam PEEK_PARTS = USE_FLOPS ? 1 : COLUMNS;

  integer peek_parts;
  // The arrays index with the low bits of the address, and the padding bits
  // of the last macro column are filled and never returned.
  /* verilator lint_off UNUSEDSIGNAL */
  integer peek_address;
  reg [PADDED_W-1:0] peek_word;
  /* verilator lint_on UNUSEDSIGNAL */
  event peek_now;

  initial peek_parts = 0;

  task peek;
    input integer address;
    output [WIDTH-1:0] word;
    begin
      if (address < 0 || address >= DEPTH) begin
        $display("ERROR: %m: peek(%0d) is outside the %0d-word array", address, DEPTH);
        $finish;
      end else begin
        peek_address = address;
        peek_word    = {PADDED_W{1'b0}};
        peek_parts   = 0;
        ->peek_now;
        wait (peek_parts == PEEK_PARTS);
        word = peek_word[WIDTH-1:0];
      end
    end
  endtask
`endif

  genvar row;
  genvar column;

  generate
    if (USE_FLOPS) begin : flops
      reg  [WIDTH-1:0] memory       [0:DEPTH-1];
      reg  [WIDTH-1:0] rdata_q;
      wire             access_en;
      wire             access_we;
      wire [   AW-1:0] access_addr;
      wire [WIDTH-1:0] access_wdata;

      if (REG_PINS) begin : pins
        reg             en_q;
        reg             we_q;
        reg [   AW-1:0] addr_q;
        reg [WIDTH-1:0] wdata_q;

        // Taken every cycle, so reset leaves them defined after one edge.
        always @(posedge clk) begin
          en_q    <= en;
          we_q    <= we;
          addr_q  <= addr;
          wdata_q <= wdata;
        end

        assign access_en    = en_q;
        assign access_we    = we_q;
        assign access_addr  = addr_q;
        assign access_wdata = wdata_q;
      end else begin : direct
        assign access_en    = en;
        assign access_we    = we;
        assign access_addr  = addr;
        assign access_wdata = wdata;
      end

      always @(posedge clk) begin
        if (access_en) begin
          if (access_we) memory[access_addr] <= access_wdata;
          else rdata_q <= memory[access_addr];
        end
      end

      assign rdata = rdata_q;

`ifndef SYNTHESIS
      integer inject_seen;
      reg [INJECT_SLOT_W-1:0] slot;

      initial inject_seen = 0;

      always @(inject_total) begin
        while (inject_seen < inject_total) begin
          slot                                             = inject_seen[INJECT_SLOT_W-1:0];
          memory[inject_address[slot]][inject_bit_a[slot]] = ~memory[inject_address[slot]][inject_bit_a[slot]];
          if (inject_bit_b[slot] >= 0)
            memory[inject_address[slot]][inject_bit_b[slot]] = ~memory[inject_address[slot]][inject_bit_b[slot]];
          inject_seen = inject_seen + 1;
        end
      end

      always @(peek_now) begin
        if (access_en && access_we && access_addr == peek_address[AW-1:0]) peek_word[WIDTH-1:0] = access_wdata;
        else peek_word[WIDTH-1:0] = memory[peek_address];
        peek_parts = peek_parts + 1;
      end
`endif
    end else begin : tiles
      wire [MACRO_AW-1:0] macro_addr;
      wire [ROWS-1:0] row_hit;
      wire [PADDED_W-1:0] wdata_padded;
      wire [ROWS*WIDTH-1:0] row_rdata;

      // address split
      if (AW > MACRO_AW) begin : upper
        assign macro_addr = addr[MACRO_AW-1:0];
        for (row = 0; row < ROWS; row = row + 1) begin : row_ids
          localparam [AW-MACRO_AW-1:0] ROW_ID = row;
          assign row_hit[row] = (addr[AW-1:MACRO_AW] == ROW_ID);
        end
      end else if (AW < MACRO_AW) begin : extend
        assign macro_addr = {{(MACRO_AW - AW) {1'b0}}, addr};
        assign row_hit    = 1'b1;
      end else begin : exact
        assign macro_addr = addr;
        assign row_hit    = 1'b1;
      end

      if (PADDED_W > WIDTH) begin : pad
        assign wdata_padded = {{(PADDED_W - WIDTH) {1'b0}}, wdata};
      end else begin : no_pad
        assign wdata_padded = wdata;
      end

      // macro pins
      wire [         ROWS-1:0] access_ce;
      wire [         ROWS-1:0] access_we;
      wire [ROWS*MACRO_AW-1:0] access_addr;
      wire [     PADDED_W-1:0] access_wdata;

      if (REG_PINS) begin : pins
        reg [         ROWS-1:0] ce_q;
        reg [         ROWS-1:0] we_q;
        reg [ROWS*MACRO_AW-1:0] addr_q;
        reg [     PADDED_W-1:0] wdata_q;

        // One register of each pin per row keeps the loads of a flop to the
        // macros of one row. A row's write and address registers load only
        // with its enable, which keeps the copies apart in synthesis. The
        // enables are taken every cycle, so reset leaves them defined after
        // one edge.
        for (row = 0; row < ROWS; row = row + 1) begin : row_pins
          always @(posedge clk) begin
            ce_q[row] <= en & row_hit[row];
            if (en & row_hit[row]) begin
              we_q[row]                      <= we;
              addr_q[MACRO_AW*row+:MACRO_AW] <= macro_addr;
            end
          end
        end

        always @(posedge clk) begin
          wdata_q <= wdata_padded;
        end

        assign access_ce    = ce_q;
        assign access_we    = we_q;
        assign access_addr  = addr_q;
        assign access_wdata = wdata_q;
      end else begin : direct
        assign access_ce    = {ROWS{en}} & row_hit;
        assign access_we    = {ROWS{we}};
        assign access_addr  = {ROWS{macro_addr}};
        assign access_wdata = wdata_padded;
      end

      // macro array
      for (row = 0; row < ROWS; row = row + 1) begin : rows
        wire                macro_ce;
        wire                macro_we;
        wire [MACRO_AW-1:0] macro_row_addr;
        // The padding bits of the last column are written as zeros and never read.
        /* verilator lint_off UNUSEDSIGNAL */
        wire [PADDED_W-1:0] row_padded;
        /* verilator lint_on UNUSEDSIGNAL */

        assign macro_ce                    = access_ce[row];
        assign macro_we                    = access_we[row];
        assign macro_row_addr              = access_addr[MACRO_AW*row+:MACRO_AW];
        assign row_rdata[WIDTH*row+:WIDTH] = row_padded[WIDTH-1:0];

        for (column = 0; column < COLUMNS; column = column + 1) begin : columns
          if (KIND == KIND_2048X39) begin : macro
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (macro_ce),
                .we_in  (macro_we),
                .addr_in(macro_row_addr),
                .wd_in  (access_wdata[MACRO_WIDTH*column+:MACRO_WIDTH]),
                .rd_out (row_padded[MACRO_WIDTH*column+:MACRO_WIDTH])
            );
          end else if (KIND == KIND_256X32) begin : macro
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (macro_ce),
                .we_in  (macro_we),
                .addr_in(macro_row_addr),
                .wd_in  (access_wdata[MACRO_WIDTH*column+:MACRO_WIDTH]),
                .rd_out (row_padded[MACRO_WIDTH*column+:MACRO_WIDTH])
            );
          end else if (KIND == KIND_256X64) begin : macro
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (macro_ce),
                .we_in  (macro_we),
                .addr_in(macro_row_addr),
                .wd_in  (access_wdata[MACRO_WIDTH*column+:MACRO_WIDTH]),
                .rd_out (row_padded[MACRO_WIDTH*column+:MACRO_WIDTH])
            );
          end else if (KIND == KIND_256X128) begin : macro
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (macro_ce),
                .we_in  (macro_we),
                .addr_in(macro_row_addr),
                .wd_in  (access_wdata[MACRO_WIDTH*column+:MACRO_WIDTH]),
                .rd_out (row_padded[MACRO_WIDTH*column+:MACRO_WIDTH])
            );
          end else begin : macro
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (macro_ce),
                .we_in  (macro_we),
                .addr_in(macro_row_addr),
                .wd_in  (access_wdata[MACRO_WIDTH*column+:MACRO_WIDTH]),
                .rd_out (row_padded[MACRO_WIDTH*column+:MACRO_WIDTH])
            );
          end

`ifndef SYNTHESIS
          localparam FIRST_BIT = MACRO_WIDTH * column;

          integer inject_seen;
          reg [INJECT_SLOT_W-1:0] slot;
          reg [31:0] word;
          integer offset;
          reg [MACRO_AW-1:0] flip_address;
          reg [MACRO_BW-1:0] flip_bit;

          initial inject_seen = 0;

          always @(inject_total) begin
            while (inject_seen < inject_total) begin
              slot = inject_seen[INJECT_SLOT_W-1:0];
              word = $unsigned(inject_address[slot]);
              if ((word >> MACRO_AW) == row) begin
                flip_address = word[MACRO_AW-1:0];
                offset       = inject_bit_a[slot] - FIRST_BIT;
                if (offset >= 0 && offset < MACRO_WIDTH) begin
                  flip_bit = offset[MACRO_BW-1:0];
                  macro.u_macro.flip(flip_address, flip_bit);
                end
                offset = inject_bit_b[slot] - FIRST_BIT;
                if (inject_bit_b[slot] >= 0 && offset >= 0 && offset < MACRO_WIDTH) begin
                  flip_bit = offset[MACRO_BW-1:0];
                  macro.u_macro.flip(flip_address, flip_bit);
                end
              end
              inject_seen = inject_seen + 1;
            end
          end

          always @(peek_now) begin
            if (($unsigned(peek_address) >> MACRO_AW) == row) begin
              if (macro_ce && macro_we && macro_row_addr == peek_address[MACRO_AW-1:0])
                peek_word[FIRST_BIT+:MACRO_WIDTH] = access_wdata[FIRST_BIT+:MACRO_WIDTH];
              else peek_word[FIRST_BIT+:MACRO_WIDTH] = macro.u_macro.memory[peek_address%MACRO_DEPTH];
              peek_parts = peek_parts + 1;
            end
          end
`endif
        end
      end

      // read row select
      if (ROWS > 1) begin : select
        reg     [ ROWS-1:0] row_select;
        reg     [WIDTH-1:0] rdata_merged;
        integer             row_index;

        wire                row_read;
        wire    [ ROWS-1:0] row_read_hit;

        if (REG_PINS) begin : select_delayed
          reg            read_q;
          reg [ROWS-1:0] row_q;

          always @(posedge clk) begin
            read_q <= en & ~we;
            row_q  <= row_hit;
          end

          assign row_read     = read_q;
          assign row_read_hit = row_q;
        end else begin : select_direct
          assign row_read     = en & ~we;
          assign row_read_hit = row_hit;
        end

        always @(posedge clk) begin
          if (row_read) row_select <= row_read_hit;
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
    end
  endgenerate

endmodule
