// First-word fall-through FIFO
//
// Up to 4,096 bits the entries are flops and the head is read straight from
// the array. Larger FIFOs keep their entries in fakeregfile tiles, whose read
// data arrives a cycle after the read, so we put a two-entry prefetch buffer
// in front of them. A push goes straight into the buffer while the RAM holds
// nothing, and the RAM is read ahead as soon as the buffer has room for the
// word, which keeps the head valid in the cycle after any push, as with flops.
module sur_fifo (
  clk,
  rst_n,
  push,
  push_data,
  pop,
  pop_data,
  empty,
  full,
  count
);

  parameter WIDTH = 32;
  parameter DEPTH = 16;

  localparam CW = $clog2(DEPTH + 1);
  localparam FLOP_BITS = 4096;
  localparam USE_FLOPS = (WIDTH * DEPTH <= FLOP_BITS);
  localparam [31:0] DEPTH_WORD = DEPTH;
  localparam [CW-1:0] COUNT_ONE = 1;
  localparam [CW-1:0] COUNT_FULL = DEPTH_WORD[CW-1:0];

  input clk;
  input rst_n;
  input push;
  input [WIDTH-1:0] push_data;
  input pop;
  output [WIDTH-1:0] pop_data;
  output empty;
  output full;
  output [CW-1:0] count;

  reg [CW-1:0] count_q;

  // occupancy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_q <= {CW{1'b0}};
    else if (push && !pop) count_q <= count_q + COUNT_ONE;
    else if (pop && !push) count_q <= count_q - COUNT_ONE;
  end

  assign count = count_q;
  assign empty = (count_q == {CW{1'b0}});
  assign full  = (count_q == COUNT_FULL);

  generate
    if (USE_FLOPS) begin : flops
      localparam PW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
      localparam [31:0] LAST_WORD = DEPTH - 1;
      localparam [PW-1:0] LAST = LAST_WORD[PW-1:0];
      localparam [PW-1:0] POINTER_ONE = 1;

      reg [WIDTH-1:0] memory[0:DEPTH-1];
      reg [PW-1:0] write_pointer;
      reg [PW-1:0] read_pointer;

      always @(posedge clk) begin
        if (push) memory[write_pointer] <= push_data;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_pointer <= {PW{1'b0}};
          read_pointer  <= {PW{1'b0}};
        end else begin
          if (push) write_pointer <= (write_pointer == LAST) ? {PW{1'b0}} : write_pointer + POINTER_ONE;
          if (pop) read_pointer <= (read_pointer == LAST) ? {PW{1'b0}} : read_pointer + POINTER_ONE;
        end
      end

      // A pointer past the last entry is never reached from reset, but a
      // netlist proved from any start state reads something there, so the
      // RTL reads zero rather than x.
      if (DEPTH == (1 << PW)) begin : whole
        assign pop_data = memory[read_pointer];
      end else begin : clamped
        assign pop_data = (read_pointer > LAST) ? {WIDTH{1'b0}} : memory[read_pointer];
      end
    end else begin : macros
      // The RAM never holds more than DEPTH - 2 words, because the buffer and
      // the read in flight hold two words whenever the RAM holds any.
      localparam RAM_DEPTH = (DEPTH > 2) ? DEPTH - 2 : 1;
      localparam PW = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1;
      localparam [31:0] LAST_WORD = RAM_DEPTH - 1;
      localparam [PW-1:0] LAST = LAST_WORD[PW-1:0];
      localparam [PW-1:0] POINTER_ONE = 1;

      reg [PW-1:0] write_pointer;
      reg [PW-1:0] read_pointer;
      reg [CW-1:0] ram_count;
      reg read_pending;
      reg [1:0] buffer_count;
      reg [WIDTH-1:0] buffer_head;
      reg [WIDTH-1:0] buffer_next;
      wire [WIDTH-1:0] ram_rdata;
      wire [1:0] buffer_kept;
      wire buffer_room;
      wire bypass;
      wire ram_write;
      wire ram_read;
      wire first_valid;
      wire second_valid;
      wire [WIDTH-1:0] first_data;

      // buffer and RAM control
      assign buffer_kept  = buffer_count - {1'b0, pop};
      assign buffer_room  = (buffer_kept == 2'd0) || (buffer_kept == 2'd1 && !read_pending);
      assign bypass       = push && (ram_count == {CW{1'b0}}) && buffer_room;
      assign ram_write    = push && !bypass;
      assign ram_read     = (ram_count != {CW{1'b0}}) && buffer_room;

      // words entering the buffer, the one read last cycle ahead of a push
      assign first_valid  = read_pending || bypass;
      assign second_valid = read_pending && bypass;
      assign first_data   = read_pending ? ram_rdata : push_data;

      always @(posedge clk) begin
        if (buffer_kept == 2'd0) begin
          if (first_valid) buffer_head <= first_data;
          if (second_valid) buffer_next <= push_data;
        end else begin
          if (pop) buffer_head <= buffer_next;
          if (first_valid) buffer_next <= first_data;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_pointer <= {PW{1'b0}};
          read_pointer  <= {PW{1'b0}};
          ram_count     <= {CW{1'b0}};
          read_pending  <= 1'b0;
          buffer_count  <= 2'd0;
        end else begin
          if (ram_write) write_pointer <= (write_pointer == LAST) ? {PW{1'b0}} : write_pointer + POINTER_ONE;
          if (ram_read) read_pointer <= (read_pointer == LAST) ? {PW{1'b0}} : read_pointer + POINTER_ONE;
          if (ram_write && !ram_read) ram_count <= ram_count + COUNT_ONE;
          else if (ram_read && !ram_write) ram_count <= ram_count - COUNT_ONE;
          read_pending <= ram_read;
          buffer_count <= buffer_kept + {1'b0, first_valid} + {1'b0, second_valid};
        end
      end

      sur_ram_1r1w #(
          .DEPTH(RAM_DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk  (clk),
          .wen  (ram_write),
          .waddr(write_pointer),
          .wdata(push_data),
          .ren  (ram_read),
          .raddr(read_pointer),
          .rdata(ram_rdata)
      );

      assign pop_data = buffer_head;
    end
  endgenerate

endmodule
