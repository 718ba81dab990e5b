// Unit testbench of sur_mul against wide integer arithmetic
module tb_sur_mul;

  localparam int LATENCY = 3;
  localparam int OPERATIONS = 20000;
  localparam int WATCHDOG_CYCLES = 100000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // the three shapes used in sur_arith: notional, market bound, collar
  logic [63:0] notional_a;
  logic [31:0] notional_b;
  logic [95:0] notional_addend;
  logic [95:0] notional_product;
  logic [63:0] bound_a;
  logic [16:0] bound_b;
  logic [81:0] bound_addend;
  logic [81:0] bound_product;
  logic [81:0] early_product;
  logic [65:0] collar_a;
  logic [14:0] collar_b;
  logic [81:0] collar_addend;
  logic [81:0] collar_product;

  sur_mul #(.A_W(64), .B_W(32), .P_W(96)) notional_mul (
    .clk(clk),
    .a(notional_a),
    .b(notional_b),
    .addend(notional_addend),
    .product(notional_product)
  );

  sur_mul #(.A_W(64), .B_W(17), .P_W(82)) bound_mul (
    .clk(clk),
    .a(bound_a),
    .b(bound_b),
    .addend(bound_addend),
    .product(bound_product)
  );

  // the bound shape without the product register, one cycle earlier
  sur_mul #(.A_W(64), .B_W(17), .P_W(82), .REGISTERED(0)) early_mul (
    .clk(clk),
    .a(bound_a),
    .b(bound_b),
    .addend(bound_addend),
    .product(early_product)
  );

  sur_mul #(.A_W(66), .B_W(15), .P_W(82)) collar_mul (
    .clk(clk),
    .a(collar_a),
    .b(collar_b),
    .addend(collar_addend),
    .product(collar_product)
  );

  logic [95:0] expect_notional [$];
  logic [81:0] expect_bound [$];
  logic [81:0] expect_early [$];
  logic [81:0] expect_collar [$];
  int errors = 0;
  int cycles = 0;
  int passed_through = 0;

  function automatic logic [63:0] pick64();
    case ($urandom_range(0, 9))
      0: return 64'h8000_0000_0000_0000;
      1: return 64'h7FFF_FFFF_FFFF_FFFF;
      2: return 64'hFFFF_FFFF_FFFF_FFFF;
      3: return 64'd0;
      4: return 64'd1 << $urandom_range(0, 63);
      5: return -(64'd1 << $urandom_range(0, 62));
      // near zero, so that carries run through whole segments
      6: return 64'(signed'($urandom_range(0, 16)) - 8);
      default: return {$urandom, $urandom};
    endcase
  endfunction

  function automatic logic [31:0] pick32();
    case ($urandom_range(0, 7))
      0: return 32'h8000_0000;
      1: return 32'h7FFF_FFFF;
      2: return 32'hFFFF_FFFF;
      3: return 32'd1 << $urandom_range(0, 31);
      default: return $urandom;
    endcase
  endfunction

  // carries that cross a whole segment of the notional shape
  always @(posedge clk) begin
    for (int k = 1; k < 4; k++)
      if (notional_mul.carry_in[k] && !notional_mul.carry_out_q[k-1])
        passed_through <= passed_through + 1;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $error("watchdog: no finish after %0d cycles", cycles);
      $finish;
    end
  end

  initial begin
    logic signed [127:0] wide;
    logic [63:0] addend_low;
    // drive and check on the falling edge, away from the sampling edge
    for (int n = 0; n < OPERATIONS + LATENCY; n++) begin
      @(negedge clk);
      if (n >= LATENCY - 1 && n < OPERATIONS + LATENCY - 1) begin
        logic [81:0] want_early;
        want_early = expect_early.pop_front();
        if (early_product !== want_early) begin
          errors++;
          $error("early bound %0d: got %h want %h", n, early_product, want_early);
        end
      end
      if (n >= LATENCY) begin
        logic [95:0] want_notional;
        logic [81:0] want_bound;
        logic [81:0] want_collar;
        want_notional = expect_notional.pop_front();
        want_bound = expect_bound.pop_front();
        want_collar = expect_collar.pop_front();
        if (notional_product !== want_notional) begin
          errors++;
          $error("notional %0d: got %h want %h", n, notional_product, want_notional);
        end
        if (bound_product !== want_bound) begin
          errors++;
          $error("bound %0d: got %h want %h", n, bound_product, want_bound);
        end
        if (collar_product !== want_collar) begin
          errors++;
          $error("collar %0d: got %h want %h", n, collar_product, want_collar);
        end
      end
      if (n < OPERATIONS) begin
        notional_a = pick64();
        notional_b = pick32();
        case (n % 3)
          0: notional_addend = {pick32(), pick64()};
          1: begin
            addend_low = pick64();
            notional_addend = {{32{addend_low[63]}}, addend_low};
          end
          default: notional_addend = 96'd0;
        endcase
        bound_a = pick64();
        bound_b = {1'b0, pick32()};
        bound_addend = {{5{bound_a[63]}}, bound_a, 13'h1FFF};
        collar_a = {2'b00, pick64()};
        if (n % 2 == 0)
          collar_a[64] = 1'b1;
        collar_b = 15'd10000;
        collar_addend = {{5{bound_a[63]}}, bound_a, 13'h1FFF};

        wide = $signed(notional_a) * $signed(notional_b) + $signed(notional_addend);
        expect_notional.push_back(wide[95:0]);
        wide = $signed(bound_a) * $signed(bound_b) + $signed(bound_addend);
        expect_bound.push_back(wide[81:0]);
        expect_early.push_back(wide[81:0]);
        wide = $signed(collar_a) * $signed(collar_b) + $signed(collar_addend);
        expect_collar.push_back(wide[81:0]);
      end
    end
    if (passed_through == 0) begin
      errors++;
      $error("no carry crossed a whole segment");
    end
    $display("carries across a segment: %0d", passed_through);
    if (errors == 0)
      $display("TEST PASSED");
    else
      $error("%0d mismatches", errors);
    $finish;
  end

endmodule
