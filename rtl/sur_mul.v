// Pipelined signed multiply-add, product three cycles after the operands
//
// The operands are cut into 16-bit chunks, and every pair of chunks is
// multiplied as 17x17 signed numbers in the first cycle (a low chunk gets a
// zero on top, the top chunk its sign). The second cycle reduces the shifted
// partial products and the addend to two vectors with 3:2 compressors and adds
// them in 24-bit segments, each with its own carry out. The third cycle passes
// the carries up the segments and adds them in. The product is a * b + addend
// modulo 2^P_W. With REGISTERED at 0 the product comes straight from the
// carry logic in the third cycle, for a user that registers it after a little
// logic of its own.
module sur_mul (
  clk,
  a,
  b,
  addend,
  product
);

  parameter A_W = 64;
  parameter B_W = 32;
  parameter P_W = 96;
  parameter REGISTERED = 1;

  localparam CHUNK = 16;
  localparam A_CHUNKS = (A_W + CHUNK - 1) / CHUNK;
  localparam B_CHUNKS = (B_W + CHUNK - 1) / CHUNK;
  localparam A_EXT_W = CHUNK * A_CHUNKS + 1;
  localparam B_EXT_W = CHUNK * B_CHUNKS + 1;
  localparam PARTIALS = A_CHUNKS * B_CHUNKS;
  localparam PARTIAL_W = 2 * (CHUNK + 1);
  localparam TERMS = PARTIALS + 1;
  localparam SEGMENT = 24;
  localparam SEGMENTS = (P_W + SEGMENT - 1) / SEGMENT;

  input clk;
  input [A_W-1:0] a;
  input [B_W-1:0] b;
  input [P_W-1:0] addend;
  output [P_W-1:0] product;

  // terms left after a number of 3:2 levels
  function integer terms_after;
    input integer levels;
    integer step;
    integer count;
    begin
      count = TERMS;
      for (step = 0; step < levels; step = step + 1) count = 2 * (count / 3) + (count % 3);
      terms_after = count;
    end
  endfunction

  function integer level_count;
    input integer start;
    integer count;
    begin
      level_count = 0;
      count       = start;
      while (count > 2) begin
        count       = 2 * (count / 3) + (count % 3);
        level_count = level_count + 1;
      end
    end
  endfunction

  localparam LEVELS = level_count(TERMS);

  wire [A_EXT_W-1:0] a_ext;
  wire [B_EXT_W-1:0] b_ext;

  reg [PARTIALS*PARTIAL_W-1:0] partial_q;
  reg [P_W-1:0] addend_q;

  wire [TERMS*P_W-1:0] terms;
  wire [P_W-1:0] tree_sum;
  wire [P_W-1:0] tree_carry;

  reg [P_W-1:0] segment_q;
  reg [SEGMENTS-2:0] carry_out_q;
  wire [SEGMENTS-1:0] carry_in;
  wire [P_W-1:0] total;

  assign a_ext = {{(A_EXT_W - A_W) {a[A_W-1]}}, a};
  assign b_ext = {{(B_EXT_W - B_W) {b[B_W-1]}}, b};

  genvar i;
  genvar j;
  genvar level;
  genvar group;
  genvar segment;

  // partial products
  generate
    for (i = 0; i < A_CHUNKS; i = i + 1) begin : a_chunk
      for (j = 0; j < B_CHUNKS; j = j + 1) begin : b_chunk
        wire signed [CHUNK:0] a_part;
        wire signed [CHUNK:0] b_part;
        wire signed [PARTIAL_W-1:0] partial;

        if (i == A_CHUNKS - 1) begin : a_top
          assign a_part = a_ext[CHUNK*i+:CHUNK+1];
        end else begin : a_low
          assign a_part = {1'b0, a_ext[CHUNK*i+:CHUNK]};
        end

        if (j == B_CHUNKS - 1) begin : b_top
          assign b_part = b_ext[CHUNK*j+:CHUNK+1];
        end else begin : b_low
          assign b_part = {1'b0, b_ext[CHUNK*j+:CHUNK]};
        end

        assign partial = a_part * b_part;

        always @(posedge clk) begin
          partial_q[PARTIAL_W*(i*B_CHUNKS+j)+:PARTIAL_W] <= partial;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    addend_q <= addend;
  end

  // shifted terms
  generate
    for (i = 0; i < A_CHUNKS; i = i + 1) begin : a_term
      for (j = 0; j < B_CHUNKS; j = j + 1) begin : b_term
        localparam SHIFT = CHUNK * (i + j);
        localparam INDEX = i * B_CHUNKS + j;
        wire [PARTIAL_W-1:0] partial;
        // Bits shifted past the product width drop out of the sum modulo 2^P_W.
        /* verilator lint_off UNUSEDSIGNAL */
        wire [P_W-1:0] extended;
        /* verilator lint_on UNUSEDSIGNAL */

        assign partial  = partial_q[PARTIAL_W*INDEX+:PARTIAL_W];
        assign extended = {{(P_W - PARTIAL_W) {partial[PARTIAL_W-1]}}, partial};

        if (SHIFT == 0) begin : unshifted
          assign terms[P_W*INDEX+:P_W] = extended;
        end else if (SHIFT < P_W) begin : shifted
          assign terms[P_W*INDEX+:P_W] = {extended[P_W-SHIFT-1:0], {SHIFT{1'b0}}};
        end else begin : beyond
          assign terms[P_W*INDEX+:P_W] = {P_W{1'b0}};
        end
      end
    end
  endgenerate

  assign terms[P_W*PARTIALS+:P_W] = addend_q;

  // carry-save tree
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : stage
      localparam COUNT = terms_after(level);
      wire [COUNT*P_W-1:0] vectors;

      if (level == 0) begin : inputs
        assign vectors = terms;
      end else begin : compress
        localparam PREVIOUS = terms_after(level - 1);
        localparam GROUPS = PREVIOUS / 3;
        localparam REST = PREVIOUS % 3;
        wire [PREVIOUS*P_W-1:0] previous;

        assign previous = stage[level-1].vectors;

        for (group = 0; group < GROUPS; group = group + 1) begin : adder
          wire [P_W-1:0] x;
          wire [P_W-1:0] y;
          wire [P_W-1:0] z;
          wire [P_W-2:0] majority;

          assign x = previous[P_W*(3*group)+:P_W];
          assign y = previous[P_W*(3*group+1)+:P_W];
          assign z = previous[P_W*(3*group+2)+:P_W];
          assign majority = (x[P_W-2:0] & y[P_W-2:0]) | (x[P_W-2:0] & z[P_W-2:0]) | (y[P_W-2:0] & z[P_W-2:0]);
          assign vectors[P_W*(2*group)+:P_W] = x ^ y ^ z;
          assign vectors[P_W*(2*group+1)+:P_W] = {majority, 1'b0};
        end

        if (REST > 0) begin : pass
          assign vectors[P_W*(2*GROUPS)+:P_W*REST] = previous[P_W*(3*GROUPS)+:P_W*REST];
        end
      end
    end
  endgenerate

  assign tree_sum   = stage[LEVELS].vectors[0+:P_W];
  assign tree_carry = stage[LEVELS].vectors[P_W+:P_W];

  // segment adds
  generate
    for (segment = 0; segment < SEGMENTS; segment = segment + 1) begin : part
      localparam BASE = SEGMENT * segment;
      localparam WIDTH = (P_W - BASE < SEGMENT) ? P_W - BASE : SEGMENT;

      if (segment < SEGMENTS - 1) begin : carried
        wire [WIDTH:0] sum;

        assign sum = {1'b0, tree_sum[BASE+:WIDTH]} + {1'b0, tree_carry[BASE+:WIDTH]};

        always @(posedge clk) begin
          segment_q[BASE+:WIDTH] <= sum[WIDTH-1:0];
          carry_out_q[segment]   <= sum[WIDTH];
        end
      end else begin : top
        always @(posedge clk) begin
          segment_q[BASE+:WIDTH] <= tree_sum[BASE+:WIDTH] + tree_carry[BASE+:WIDTH];
        end
      end

      // carry into this segment
      if (segment == 0) begin : first
        assign carry_in[segment] = 1'b0;
      end else begin : later
        assign carry_in[segment] = carry_out_q[segment-1] | (&segment_q[BASE-SEGMENT+:SEGMENT] & carry_in[segment-1]);
      end

      assign total[BASE+:WIDTH] = segment_q[BASE+:WIDTH] + {{(WIDTH - 1) {1'b0}}, carry_in[segment]};
    end
  endgenerate

  // product
  generate
    if (REGISTERED != 0) begin : registered
      reg [P_W-1:0] product_q;

      always @(posedge clk) begin
        product_q <= total;
      end

      assign product = product_q;
    end else begin : direct
      assign product = total;
    end
  endgenerate

endmodule
