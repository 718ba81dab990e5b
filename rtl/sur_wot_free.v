// Free list of the handle allocator
//
// Freed tokens are stored with eight Hsiao check bits in a one-read one-write
// RAM, behind a two-entry read-ahead buffer that works as the one in sur_fifo.
// A word is decoded on its way from the RAM into the buffer: a single-bit error
// is corrected, and a double-bit error drops the token and pulses drop. With
// scrub_en we walk the stored words in cycles in which neither port is used,
// and write a corrected single back unless a push has written its row since.
module sur_wot_free (
  clk,
  rst_n,
  push,
  push_token,
  pop,
  head_valid,
  head_token,
  head_count,
  drop,
  scrub_en,
  scrub_hold,
  scrub_lap,
  err_valid,
  err_double,
  err_addr,
  err_scrub
);

  `include "sur_defs.vh"

  parameter DEPTH = 32768;

  localparam AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CW = $clog2(DEPTH + 1);
  localparam CHECK_W = 8;
  localparam WORD_W = SUR_TOKEN_W + CHECK_W;
  localparam ADDR_W = 16;
  localparam [31:0] LAST_WORD = DEPTH - 1;
  localparam [AW-1:0] LAST = LAST_WORD[AW-1:0];
  localparam [AW-1:0] ROW_ONE = 1;
  localparam [CW-1:0] COUNT_ONE = 1;

  input clk;
  input rst_n;
  input push;
  input [SUR_TOKEN_W-1:0] push_token;
  input pop;
  output head_valid;
  output [SUR_TOKEN_W-1:0] head_token;
  output [1:0] head_count;
  output drop;
  input scrub_en;
  input scrub_hold;
  output scrub_lap;
  output err_valid;
  output err_double;
  output [ADDR_W-1:0] err_addr;
  output err_scrub;

  function [AW-1:0] next_row;
    input [AW-1:0] row;
    begin
      next_row = (row == LAST) ? {AW{1'b0}} : row + ROW_ONE;
    end
  endfunction

  // stored part of the list
  reg  [         AW-1:0] write_row;
  reg  [         AW-1:0] read_row;
  reg  [         CW-1:0] ram_count;

  // read-ahead buffer
  reg                    read_pending;
  reg  [         AW-1:0] pending_row;
  reg  [            1:0] buffer_count;
  reg  [SUR_TOKEN_W-1:0] buffer_head;
  reg  [SUR_TOKEN_W-1:0] buffer_next;
  wire [            1:0] buffer_kept;
  wire                   buffer_room;
  wire                   bypass;
  wire                   ram_write;
  wire                   ram_read;
  wire                   incoming;
  wire                   first_valid;
  wire                   second_valid;
  wire [SUR_TOKEN_W-1:0] first_data;

  // walk
  reg  [         AW-1:0] walk_row;
  reg  [         CW-1:0] walk_ahead;
  reg                    walk_pending;
  reg  [         AW-1:0] walk_read_row;
  reg                    lap_q;
  wire                   idle;
  wire                   walk_go;
  wire                   walk_at_end;
  wire                   walk_restart;
  wire [         AW-1:0] walk_target;
  wire [         CW-1:0] walk_target_ahead;
  wire                   walk_read;

  // write-back of a corrected word
  reg                    fix_valid;
  reg  [         AW-1:0] fix_row;
  reg  [SUR_TOKEN_W-1:0] fix_token;
  wire                   fix_go;
  wire                   fix_overwritten;
  wire [    CHECK_W-1:0] fix_check;

  // scrub finding waiting for the report port
  reg                    finding_valid;
  reg  [         AW-1:0] finding_row;
  reg                    finding_double;
  wire                   finding_show;

  // RAM ports and decode
  wire                   ram_wen;
  wire [         AW-1:0] ram_waddr;
  wire [     WORD_W-1:0] ram_wdata;
  wire                   ram_ren;
  wire [         AW-1:0] ram_raddr;
  wire [     WORD_W-1:0] ram_rdata;
  wire [     WORD_W-1:0] stored_word;
  wire [    CHECK_W-1:0] push_check;
  wire [SUR_TOKEN_W-1:0] read_fixed;
  wire                   read_single;
  wire                   read_double;
  // the syndrome and the lane flags repeat what single and double say
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    CHECK_W-1:0] unused_syndrome;
  wire [            1:0] unused_lane_flags;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   op_finding;

  // outputs
  reg                    err_valid_q;
  reg                    err_double_q;
  reg                    err_scrub_q;
  reg  [         AW-1:0] err_row_q;

  // read-ahead, pushes straight into the buffer while nothing is stored
  assign buffer_kept  = buffer_count - {1'b0, pop};
  assign buffer_room  = (buffer_kept == 2'd0) || (buffer_kept == 2'd1 && !read_pending);
  assign bypass       = push && (ram_count == {CW{1'b0}}) && buffer_room;
  assign ram_write    = push && !bypass;
  assign ram_read     = (ram_count != {CW{1'b0}}) && buffer_room;

  // A double-bit word never enters the buffer, so its token is lost.
  assign incoming     = read_pending & ~read_double;
  assign first_valid  = incoming || bypass;
  assign second_valid = incoming && bypass;
  assign first_data   = incoming ? read_fixed : push_token;

  always @(posedge clk) begin
    if (buffer_kept == 2'd0) begin
      if (first_valid) buffer_head <= first_data;
      if (second_valid) buffer_next <= push_token;
    end else begin
      if (pop) buffer_head <= buffer_next;
      if (first_valid) buffer_next <= first_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_row    <= {AW{1'b0}};
      read_row     <= {AW{1'b0}};
      ram_count    <= {CW{1'b0}};
      read_pending <= 1'b0;
      pending_row  <= {AW{1'b0}};
      buffer_count <= 2'd0;
    end else begin
      if (ram_write) write_row <= next_row(write_row);
      if (ram_read) read_row <= next_row(read_row);
      if (ram_write && !ram_read) ram_count <= ram_count + COUNT_ONE;
      else if (ram_read && !ram_write) ram_count <= ram_count - COUNT_ONE;
      read_pending <= ram_read;
      pending_row  <= read_row;
      buffer_count <= buffer_kept + {1'b0, first_valid} + {1'b0, second_valid};
    end
  end

  // Walk in cycles without a push into the RAM or a read-ahead. walk_ahead
  // counts the stored words from walk_row to the write row, so it exceeds
  // ram_count once the read-ahead has passed the walk, which then goes on
  // from the head without a lap unless nothing is stored.
  assign idle              = ~ram_read & ~ram_write;
  assign walk_go           = scrub_en & ~scrub_hold & idle & ~walk_pending & ~fix_valid & ~finding_valid;
  assign walk_at_end       = (walk_ahead == {CW{1'b0}});
  assign walk_restart      = walk_at_end | (walk_ahead > ram_count);
  assign walk_target       = walk_restart ? read_row : walk_row;
  assign walk_target_ahead = walk_restart ? ram_count : walk_ahead;
  assign walk_read         = walk_go & (walk_target_ahead != {CW{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_row      <= {AW{1'b0}};
      walk_ahead    <= {CW{1'b0}};
      walk_pending  <= 1'b0;
      walk_read_row <= {AW{1'b0}};
      lap_q         <= 1'b0;
    end else begin
      if (walk_read) begin
        walk_row   <= next_row(walk_target);
        walk_ahead <= walk_target_ahead - COUNT_ONE;
      end else if (walk_go) begin
        walk_row   <= read_row;
        walk_ahead <= {CW{1'b0}};
      end else if (ram_write) begin
        walk_ahead <= walk_ahead + COUNT_ONE;
      end
      walk_pending  <= walk_read;
      walk_read_row <= walk_target;
      lap_q         <= walk_go & (walk_at_end | (ram_count == {CW{1'b0}}));
    end
  end

  // A push into the row drops its write-back, and a double is never written.
  assign fix_overwritten = ram_write & (write_row == (walk_pending ? walk_read_row : fix_row));
  assign fix_go          = fix_valid & idle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_valid      <= 1'b0;
      finding_valid  <= 1'b0;
      finding_row    <= {AW{1'b0}};
      finding_double <= 1'b0;
    end else begin
      if (walk_pending) fix_valid <= read_single & ~fix_overwritten;
      else if (fix_go || fix_overwritten) fix_valid <= 1'b0;

      if (walk_pending) begin
        finding_valid  <= read_single | read_double;
        finding_row    <= walk_read_row;
        finding_double <= read_double;
      end else if (finding_show) begin
        finding_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (walk_pending) begin
      fix_row   <= walk_read_row;
      fix_token <= read_fixed;
    end
  end

  sur_ecc_enc #(
      .DATA_W(SUR_TOKEN_W)
  ) u_fix_enc (
      .data (fix_token),
      .check(fix_check)
  );

  // RAM
  sur_ecc_enc #(
      .DATA_W(SUR_TOKEN_W)
  ) u_push_enc (
      .data (push_token),
      .check(push_check)
  );

  assign ram_wen   = ram_write | fix_go;
  assign ram_waddr = fix_go ? fix_row : write_row;
  assign ram_wdata = fix_go ? {fix_check, fix_token} : {push_check, push_token};
  assign ram_ren   = ram_read | walk_read;
  assign ram_raddr = walk_read ? walk_target : read_row;

  sur_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .wen  (ram_wen),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .ren  (ram_ren),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

`ifndef SYNTHESIS
  // Error injection for the testbench. sur_ram_1r1w has no inject task, and
  // the macro kind it tiles with depends on the size, so we keep the flips of
  // each row in a mask that is applied to the read data and cleared when the
  // row is written, which is what a flip of the stored bits would do. Bits 0
  // to 31 are the token and 32 to 39 the check bits, and a bit_b below 0 flips
  // one bit only.
  reg [WORD_W-1:0] flip_mask[0:DEPTH-1];
  reg [WORD_W-1:0] flip_read;
  integer flip_row;

  initial begin
    for (flip_row = 0; flip_row < DEPTH; flip_row = flip_row + 1) flip_mask[flip_row] = {WORD_W{1'b0}};
    flip_read = {WORD_W{1'b0}};
  end

  always @(posedge clk) begin
    if (ram_ren) flip_read <= flip_mask[ram_raddr];
    if (ram_wen) flip_mask[ram_waddr] <= {WORD_W{1'b0}};
  end

  task inject;
    input integer place;
    input integer bit_a;
    input integer bit_b;
    begin
      if (place < 0 || place >= DEPTH || bit_a < 0 || bit_a >= WORD_W || bit_b >= WORD_W) begin
        $display("ERROR: %m: inject(%0d, %0d, %0d) is outside the %0d x %0d list", place, bit_a, bit_b, DEPTH, WORD_W);
      end else begin
        flip_mask[place][bit_a] = ~flip_mask[place][bit_a];
        if (bit_b >= 0) flip_mask[place][bit_b] = ~flip_mask[place][bit_b];
      end
    end
  endtask

  assign stored_word = ram_rdata ^ flip_read;
`else
  assign stored_word = ram_rdata;
`endif

  sur_ecc_dec #(
      .DATA_W(SUR_TOKEN_W)
  ) u_dec (
      .data       (stored_word[SUR_TOKEN_W-1:0]),
      .check      (stored_word[WORD_W-1:SUR_TOKEN_W]),
      .data_fixed (read_fixed),
      .syndrome   (unused_syndrome),
      .lane_single(unused_lane_flags[0]),
      .lane_double(unused_lane_flags[1]),
      .single     (read_single),
      .double     (read_double)
  );

  // Reports: a read-ahead finding goes out at once, and a walk finding waits
  // for a cycle without one and without scrub_hold.
  assign op_finding   = read_pending & (read_single | read_double);
  assign finding_show = finding_valid & ~scrub_hold & ~op_finding;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q  <= 1'b0;
      err_double_q <= 1'b0;
      err_scrub_q  <= 1'b0;
      err_row_q    <= {AW{1'b0}};
    end else begin
      err_valid_q  <= op_finding | finding_show;
      err_double_q <= op_finding ? read_double : finding_double;
      err_scrub_q  <= ~op_finding & finding_show;
      err_row_q    <= op_finding ? pending_row : finding_row;
    end
  end

  assign head_valid = (buffer_count != 2'd0);
  assign head_token = buffer_head;
  assign head_count = buffer_count;
  assign drop       = read_pending & read_double;
  assign scrub_lap  = lap_q;
  assign err_valid  = err_valid_q;
  assign err_double = err_double_q;
  assign err_addr   = {{(ADDR_W - AW) {1'b0}}, err_row_q};
  assign err_scrub  = err_scrub_q;

endmodule
