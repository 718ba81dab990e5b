// Encoder and decoder pair for one data width, with its own checks
module mem_ecc_env #(
  parameter int DATA_W = 64,
  parameter int WORDS = 2,
  parameter int CLEAN_WORDS = 1000,
  parameter int CROSS_PAIRS = 500
) (
  input logic clk,
  output logic done,
  output int checks,
  output int errors
);

  localparam int LANES = (DATA_W + 63) / 64;
  localparam int CHECK_W = 8 * LANES;

  logic [DATA_W-1:0] data;
  logic [CHECK_W-1:0] check;
  logic [DATA_W-1:0] stored_data;
  logic [CHECK_W-1:0] stored_check;
  logic [DATA_W-1:0] data_fixed;
  logic [CHECK_W-1:0] syndrome;
  logic [LANES-1:0] lane_single;
  logic [LANES-1:0] lane_double;
  logic single;
  logic double;

  sur_ecc_enc #(
    .DATA_W(DATA_W)
  ) u_enc (
    .data(data),
    .check(check)
  );

  sur_ecc_dec #(
    .DATA_W(DATA_W)
  ) u_dec (
    .data(stored_data),
    .check(stored_check),
    .data_fixed(data_fixed),
    .syndrome(syndrome),
    .lane_single(lane_single),
    .lane_double(lane_double),
    .single(single),
    .double(double)
  );

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // stored bits of a lane: data bits first, then its eight check bits
  function automatic int lane_bits(input int lane);
    int data_bits;
    data_bits = DATA_W - 64 * lane;
    if (data_bits > 64)
      data_bits = 64;
    return data_bits + 8;
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] word;
    logic [31:0] chunk;
    chunk = '0;
    for (int i = 0; i < DATA_W; i++) begin
      if (i % 32 == 0)
        chunk = $urandom;
      word[i] = chunk[i % 32];
    end
    return word;
  endfunction

  task automatic encode(input logic [DATA_W-1:0] word, output logic [CHECK_W-1:0] word_check);
    data = word;
    #1;
    word_check = check;
  endtask

  // flip one stored bit of a lane, numbered as in lane_bits
  task automatic flip_stored(input int lane, input int position, inout logic [DATA_W-1:0] word,
                             inout logic [CHECK_W-1:0] word_check);
    if (position < lane_bits(lane) - 8)
      word[64 * lane + position] = ~word[64 * lane + position];
    else
      word_check[8 * lane + position - (lane_bits(lane) - 8)] =
        ~word_check[8 * lane + position - (lane_bits(lane) - 8)];
  endtask

  // Decode a stored word and compare every output with what the error
  // pattern must give. A double error must leave the data as stored.
  task automatic decode_check(input logic [DATA_W-1:0] word, input logic [DATA_W-1:0] corrupt,
                              input logic [CHECK_W-1:0] corrupt_check,
                              input logic [LANES-1:0] single_lanes,
                              input logic [LANES-1:0] double_lanes, input string what);
    logic [DATA_W-1:0] expected_data;
    stored_data = corrupt;
    stored_check = corrupt_check;
    #1;
    checks++;
    expected_data = (double_lanes != '0) ? corrupt : word;
    if (lane_single !== single_lanes || lane_double !== double_lanes
        || single !== (single_lanes != '0) || double !== (double_lanes != '0))
      fail($sformatf("DATA_W %0d %s: lane_single %b lane_double %b single %b double %b, expected %b %b",
             DATA_W, what, lane_single, lane_double, single, double, single_lanes, double_lanes));
    if (double_lanes == '0 && data_fixed !== word)
      fail($sformatf("DATA_W %0d %s: data_fixed %h, expected %h", DATA_W, what, data_fixed, word));
    if (double_lanes != '0 && data_fixed !== expected_data)
      fail($sformatf("DATA_W %0d %s: a double error changed the data to %h", DATA_W, what, data_fixed));
    if ((single_lanes | double_lanes) == '0 && syndrome !== '0)
      fail($sformatf("DATA_W %0d %s: syndrome %h on a clean word", DATA_W, what, syndrome));
  endtask

  // The code itself: zero data gives zero check bits, and every data bit has a
  // distinct odd column of weight three or more within its own lane.
  task automatic check_matrix();
    logic [CHECK_W-1:0] word_check;
    logic [7:0] columns[64];
    encode('0, word_check);
    checks++;
    if (word_check !== '0)
      fail($sformatf("DATA_W %0d: zero data gives check bits %h", DATA_W, word_check));
    for (int i = 0; i < DATA_W; i++) begin
      logic [DATA_W-1:0] unit;
      unit = '0;
      unit[i] = 1'b1;
      encode(unit, word_check);
      checks++;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane != i / 64 && word_check[8 * lane +: 8] !== 8'h00)
          fail($sformatf("DATA_W %0d: data bit %0d reaches check bits of lane %0d", DATA_W, i, lane));
      end
      columns[i % 64] = word_check[8 * (i / 64) +: 8];
      if ($countones(columns[i % 64]) < 3 || $countones(columns[i % 64]) % 2 == 0)
        fail($sformatf("DATA_W %0d: data bit %0d has column %h", DATA_W, i, columns[i % 64]));
      for (int j = 64 * (i / 64); j < i; j++) begin
        if (columns[j % 64] == columns[i % 64])
          fail($sformatf("DATA_W %0d: data bits %0d and %0d share column %h", DATA_W, j, i,
                 columns[i % 64]));
      end
    end
  endtask

  task automatic check_clean(input logic [DATA_W-1:0] word);
    logic [CHECK_W-1:0] word_check;
    encode(word, word_check);
    decode_check(word, word, word_check, '0, '0, "clean word");
  endtask

  // every stored bit of every lane, alone
  task automatic check_singles(input logic [DATA_W-1:0] word);
    logic [CHECK_W-1:0] word_check;
    logic [DATA_W-1:0] corrupt;
    logic [CHECK_W-1:0] corrupt_check;
    encode(word, word_check);
    for (int lane = 0; lane < LANES; lane++) begin
      for (int position = 0; position < lane_bits(lane); position++) begin
        corrupt = word;
        corrupt_check = word_check;
        flip_stored(lane, position, corrupt, corrupt_check);
        decode_check(word, corrupt, corrupt_check, LANES'(1) << lane, '0,
                     $sformatf("single at lane %0d bit %0d", lane, position));
      end
    end
  endtask

  // every pair of stored bits within each lane
  task automatic check_doubles(input logic [DATA_W-1:0] word);
    logic [CHECK_W-1:0] word_check;
    logic [DATA_W-1:0] corrupt;
    logic [CHECK_W-1:0] corrupt_check;
    encode(word, word_check);
    for (int lane = 0; lane < LANES; lane++) begin
      for (int first = 0; first < lane_bits(lane); first++) begin
        for (int second = first + 1; second < lane_bits(lane); second++) begin
          corrupt = word;
          corrupt_check = word_check;
          flip_stored(lane, first, corrupt, corrupt_check);
          flip_stored(lane, second, corrupt, corrupt_check);
          decode_check(word, corrupt, corrupt_check, '0, LANES'(1) << lane,
                       $sformatf("double at lane %0d bits %0d %0d", lane, first, second));
        end
      end
    end
  endtask

  // one single error in each of two lanes: both lanes correct
  task automatic check_cross_lanes();
    logic [DATA_W-1:0] word;
    logic [CHECK_W-1:0] word_check;
    logic [DATA_W-1:0] corrupt;
    logic [CHECK_W-1:0] corrupt_check;
    int lane_a;
    int lane_b;
    for (int pair = 0; pair < CROSS_PAIRS; pair++) begin
      word = random_data();
      encode(word, word_check);
      lane_a = $urandom_range(LANES - 1);
      lane_b = (lane_a + 1 + $urandom_range(LANES - 2)) % LANES;
      corrupt = word;
      corrupt_check = word_check;
      flip_stored(lane_a, $urandom_range(lane_bits(lane_a) - 1), corrupt, corrupt_check);
      flip_stored(lane_b, $urandom_range(lane_bits(lane_b) - 1), corrupt, corrupt_check);
      decode_check(word, corrupt, corrupt_check, (LANES'(1) << lane_a) | (LANES'(1) << lane_b),
                   '0, $sformatf("singles in lanes %0d and %0d", lane_a, lane_b));
    end
  endtask

  // An odd syndrome that names a padding bit of the short last lane names no
  // stored bit, so it must be reported as a double error. The same bit of the
  // full first lane has the same column.
  task automatic check_padding_alias();
    localparam int LAST = LANES - 1;
    logic [DATA_W-1:0] unit;
    logic [DATA_W-1:0] word;
    logic [CHECK_W-1:0] word_check;
    logic [CHECK_W-1:0] corrupt_check;
    logic [7:0] column;
    for (int position = lane_bits(LAST) - 8; position < 64; position++) begin
      unit = '0;
      unit[position] = 1'b1;
      encode(unit, word_check);
      column = word_check[7:0];
      word = random_data();
      encode(word, word_check);
      corrupt_check = word_check;
      corrupt_check[8 * LAST +: 8] = corrupt_check[8 * LAST +: 8] ^ column;
      decode_check(word, word, corrupt_check, '0, LANES'(1) << LAST,
                   $sformatf("syndrome of padding bit %0d", position));
    end
  endtask

  initial begin
    logic [DATA_W-1:0] word;
    done = 1'b0;
    checks = 0;
    errors = 0;
    @(posedge clk);

    check_matrix();

    check_clean('0);
    check_clean('1);
    for (int i = 0; i < CLEAN_WORDS; i++)
      check_clean(random_data());

    for (int i = 0; i < WORDS; i++) begin
      word = (i == 0) ? '0 : random_data();
      check_singles(word);
      check_doubles(word);
    end

    if (LANES > 1)
      check_cross_lanes();
    if (LANES > 1 && DATA_W % 64 != 0)
      check_padding_alias();

    $display("mem_ecc_env DATA_W %0d: %0d checks", DATA_W, checks);
    done = 1'b1;
  end

endmodule
