// Unit testbench of sur_rec_ram with one, two and four banks
module tb_sur_rec_ram;

  localparam int OPERATIONS = 20000;
  localparam int WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no finish after %0d cycles", cycle);
      $finish;
    end
  end

  // One table per bank count. ROW_LIMIT is cut down so that small tables
  // take the banked build.
  logic        en [3];
  logic        we [3];
  logic [5:0]  addr [3];
  logic [69:0] wdata [3];
  wire  [69:0] rd_data [3];
  wire         rd_single [3];
  wire         rd_double [3];
  wire         init_done [3];

  sur_rec_ram #(.DEPTH(12), .DATA_W(70), .ROW_LIMIT(16)) one_bank (
    .clk(clk), .rst_n(rst_n), .en(en[0]), .we(we[0]), .addr(addr[0][3:0]), .wdata(wdata[0]),
    .rd_data(rd_data[0]), .rd_single(rd_single[0]), .rd_double(rd_double[0]), .scrub_en(1'b0), .scrub_hold(1'b0),
    .scrub_join(1'b1), .scrub_ready(),
    .scrub_part_single(), .scrub_part_double(), .scrub_word_single(1'b0), .scrub_word_double(1'b0), .scrub_lap(), .scrub_err_valid(), .scrub_err_addr(), .scrub_err_double(), .init_done(init_done[0])
  );

  sur_rec_ram #(.DEPTH(25), .DATA_W(70), .ROW_LIMIT(16)) two_banks (
    .clk(clk), .rst_n(rst_n), .en(en[1]), .we(we[1]), .addr(addr[1][4:0]), .wdata(wdata[1]),
    .rd_data(rd_data[1]), .rd_single(rd_single[1]), .rd_double(rd_double[1]), .scrub_en(1'b0), .scrub_hold(1'b0),
    .scrub_join(1'b1), .scrub_ready(),
    .scrub_part_single(), .scrub_part_double(), .scrub_word_single(1'b0), .scrub_word_double(1'b0), .scrub_lap(), .scrub_err_valid(), .scrub_err_addr(), .scrub_err_double(), .init_done(init_done[1])
  );

  sur_rec_ram #(.DEPTH(60), .DATA_W(70), .ROW_LIMIT(16)) four_banks (
    .clk(clk), .rst_n(rst_n), .en(en[2]), .we(we[2]), .addr(addr[2]), .wdata(wdata[2]),
    .rd_data(rd_data[2]), .rd_single(rd_single[2]), .rd_double(rd_double[2]), .scrub_en(1'b0), .scrub_hold(1'b0),
    .scrub_join(1'b1), .scrub_ready(),
    .scrub_part_single(), .scrub_part_double(), .scrub_word_single(1'b0), .scrub_word_double(1'b0), .scrub_lap(), .scrub_err_valid(), .scrub_err_addr(), .scrub_err_double(), .init_done(init_done[2])
  );

  localparam int DEPTHS [3] = '{12, 25, 60};
  localparam int BANKS [3] = '{1, 2, 4};

  logic [69:0] model [3][64];
  int          damage [3][64];

  typedef struct {
    bit          read;
    logic [69:0] data;
    int          damage;
  } expect_t;

  expect_t due [3][$];

  // flip bits in the bank that holds the address: bank from the low bits
  task automatic flip(int table_index, int address, bit two);
    int bank = address % BANKS[table_index];
    int row = address / BANKS[table_index];
    int bit_a = $urandom_range(0, 63);
    int bit_b = two ? 70 + $urandom_range(0, 7) : -1;
    case (table_index)
      0: one_bank.gen_bank[0].ram.inject(row, bit_a, bit_b);
      1: if (bank == 0) two_banks.gen_bank[0].ram.inject(row, bit_a, bit_b);
         else two_banks.gen_bank[1].ram.inject(row, bit_a, bit_b);
      default: case (bank)
        0: four_banks.gen_bank[0].ram.inject(row, bit_a, bit_b);
        1: four_banks.gen_bank[1].ram.inject(row, bit_a, bit_b);
        2: four_banks.gen_bank[2].ram.inject(row, bit_a, bit_b);
        default: four_banks.gen_bank[3].ram.inject(row, bit_a, bit_b);
      endcase
    endcase
    damage[table_index][address] = two ? 2 : 1;
  endtask

  initial begin
    for (int t = 0; t < 3; t++) begin
      en[t] = 0;
      we[t] = 0;
      addr[t] = '0;
      wdata[t] = '0;
      foreach (model[t][a]) begin
        model[t][a] = '0;
        damage[t][a] = 0;
      end
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (init_done[0] || init_done[1] || init_done[2])
      begin errors++; $error("init done before the sweep"); end
    while (!(init_done[0] && init_done[1] && init_done[2]))
      @(negedge clk);

    for (int n = 0; n < OPERATIONS; n++) begin
      @(negedge clk);
      // results of the reads two cycles back
      for (int t = 0; t < 3; t++) begin
        expect_t e;
        if (due[t].size() == 2) begin
          e = due[t].pop_front();
          if (e.read) begin
            if (rd_double[t] !== (e.damage == 2) || rd_single[t] !== (e.damage == 1)) begin
              errors++;
              $error("table %0d: flags %b %b, want damage %0d", t, rd_single[t], rd_double[t], e.damage);
            end
            if (e.damage != 2 && rd_data[t] !== e.data) begin
              errors++;
              $error("table %0d: read %h, want %h", t, rd_data[t], e.data);
            end
          end else if (rd_single[t] !== 1'b0 || rd_double[t] !== 1'b0) begin
            errors++;
            $error("table %0d: error flags without a read", t);
          end
        end
      end
      for (int t = 0; t < 3; t++) begin
        automatic expect_t e = '{default: '0};
        automatic int a = $urandom_range(0, DEPTHS[t] - 1);
        automatic int pick = $urandom_range(0, 99);
        if (pick == 0 && damage[t][a] == 0)
          flip(t, a, $urandom_range(0, 1));
        en[t] = (pick < 80);
        we[t] = (pick < 30);
        addr[t] = 6'(a);
        wdata[t] = {$urandom, $urandom, $urandom};
        if (en[t] && we[t]) begin
          model[t][a] = wdata[t];
          damage[t][a] = 0;
        end else if (en[t]) begin
          e.read = 1;
          e.data = model[t][a];
          e.damage = damage[t][a];
        end
        due[t].push_back(e);
      end
    end
    if (errors == 0)
      $display("TEST PASSED");
    else
      $error("%0d mismatches", errors);
    $finish;
  end

endmodule
