// Scrub pipeline and write-back queue of sur_tbl
//
// A scrub taken by the table runs through four stages (bank access, bank
// read data, bank mux, decode) with its own decoder, one cycle longer than a
// read. Words that show
// an error wait in a short queue until the error report has left and, for a
// single-bit error, until the corrected word has been written back into an
// idle bank. Every write issued from the cycle of the scrub read on is compared
// with the scrub address, and a match drops the write-back so that a stale word
// never reaches the bank. The owner can ask for a decoded word to be written
// back changed (rewrite), and the same pipeline serves the table's second walk,
// which reports nothing and leaves errors in place.
//
// A word may be spread over several tables that walk together. The decode
// flags of this table's part leave on part_*, and the flags of the whole word
// come back on word_*, which decide the write-back. With REPORTS at 0 the
// queue holds write-backs only and the findings are taken from the result.
// The second walk and rewrites are for a table that walks alone, so the part
// flags and the word flags belong to the scrub walk only.
module sur_tbl_scrub #(
    parameter AW      = 14,
    parameter REPORTS = 1,
    parameter DATA_W  = 128,
    parameter CHECK_W = 16,
    parameter BANKS   = 4,
    parameter BANK_W  = 2
) (
  clk,
  rst_n,
  take,
  take_scrub,
  take_hit,
  take_addr,
  take_bank,
  room,
  wr_go,
  wr_addr,
  bank_rdata,
  result_valid,
  result_addr,
  result_single,
  result_double,
  result_syndrome,
  part_single,
  part_double,
  word_single,
  word_double,
  walk_data,
  rewrite,
  rewrite_data,
  wb_valid,
  wb_row,
  wb_bank,
  wb_word,
  wb_grant,
  report_valid,
  report_addr,
  report_double,
  report_syndrome,
  report_grant
);

  input clk;
  input rst_n;

  // scrub read taken by the table
  input take;
  input take_scrub;
  input take_hit;
  input [AW-1:0] take_addr;
  input [BANK_W-1:0] take_bank;
  output room;

  // writes issued by the table port
  input wr_go;
  input [AW-1:0] wr_addr;

  // bank read data, two cycles after the grant
  input [BANKS*(DATA_W+CHECK_W)-1:0] bank_rdata;

  // result of every scrub
  output reg result_valid;
  output reg [AW-1:0] result_addr;
  output reg result_single;
  output reg result_double;
  output reg [CHECK_W-1:0] result_syndrome;

  // decode flags of this part and of the whole word
  output part_single;
  output part_double;
  input word_single;
  input word_double;
  // owner rewrite of the decoded word
  output [DATA_W-1:0] walk_data;
  input rewrite;
  input [DATA_W-1:0] rewrite_data;

  // write-back of a corrected word
  output wb_valid;
  output [AW-BANK_W-1:0] wb_row;
  output [BANK_W-1:0] wb_bank;
  output [DATA_W+CHECK_W-1:0] wb_word;
  input wb_grant;

  // error report
  output report_valid;
  output [AW-1:0] report_addr;
  output report_double;
  output [CHECK_W-1:0] report_syndrome;
  input report_grant;

  localparam WORD_W = DATA_W + CHECK_W;
  localparam LANES = CHECK_W / 8;
  localparam QUEUE = 4;
  localparam PTR_W = 2;
  localparam COUNT_W = 3;
  localparam [COUNT_W-1:0] QUEUE_LAST = QUEUE - 1;
  localparam [0:0] REPORT_ON = REPORTS[0];

  // stage 0: bank access
  reg                         s0_valid;
  reg                         s0_scrub;
  reg                         s0_hit;
  reg     [           AW-1:0] s0_addr;
  reg     [       BANK_W-1:0] s0_bank;

  // stage 1: bank read data
  reg                         s1_valid;
  reg                         s1_scrub;
  reg                         s1_keep;
  reg                         s1_hit;
  reg     [           AW-1:0] s1_addr;
  reg     [       BANK_W-1:0] s1_bank;

  // stage 2: decode
  reg                         s2_valid;
  reg                         s2_scrub;
  reg                         s2_hit;
  reg                         s2_keep;
  reg     [           AW-1:0] s2_addr;
  reg     [       BANK_W-1:0] s2_bank;
  reg     [       WORD_W-1:0] s2_word;
  reg     [      CHECK_W-1:0] s2_syndrome_word;

  // error queue
  reg     [        QUEUE-1:0] queue_valid;
  reg     [        QUEUE-1:0] queue_report;
  reg     [        QUEUE-1:0] queue_writeback;
  reg     [        QUEUE-1:0] queue_double;
  reg     [        QUEUE-1:0] queue_keep_error;
  reg     [     QUEUE*AW-1:0] queue_addr;
  reg     [ QUEUE*BANK_W-1:0] queue_bank;
  reg     [ QUEUE*DATA_W-1:0] queue_data;
  reg     [QUEUE*CHECK_W-1:0] queue_syndrome;
  reg     [        PTR_W-1:0] head;
  reg     [        PTR_W-1:0] tail;
  reg     [      COUNT_W-1:0] count;

  wire    [       DATA_W-1:0] s2_fixed;
  wire    [      CHECK_W-1:0] s2_syndrome;
  wire                        s2_single;
  wire                        s2_double;
  wire    [      2*LANES-1:0] unused_lane_flags;
  wire    [      CHECK_W-1:0] unused_syndrome;
  wire                        unused_single;
  wire                        unused_double;
  wire    [       DATA_W-1:0] unused_flip;
  wire    [      2*LANES-1:0] unused_flag_lanes;
  wire    [       WORD_W-1:0] s1_word;
  wire    [      CHECK_W-1:0] s1_check;
  wire                        s2_read;
  wire                        s2_correct;
  wire                        s2_error;
  wire                        s2_rewrite;
  wire                        s2_push;
  wire                        s2_writeback;
  wire    [       DATA_W-1:0] s2_data;
  wire                        s0_keep;
  wire                        s1_keep_next;
  wire                        s2_keep_next;
  reg     [        QUEUE-1:0] queue_overwritten;
  wire                        head_overwritten;
  wire                        head_done;
  wire    [      CHECK_W-1:0] wb_check;
  wire    [      CHECK_W-1:0] wb_error;
  wire    [      COUNT_W-1:0] in_flight;
  reg     [      COUNT_W-1:0] count_next;

  integer                     i;

  // Write-back rights. A write to the word in the cycle of the scrub grant
  // cannot occur, because the read needs the bank free of direct writes and a
  // parked write needs a read in the same bank, so the compare starts a cycle
  // later.
  assign s0_keep      = ~(wr_go & (wr_addr == s0_addr));
  assign s1_keep_next = s1_keep & ~(wr_go & (wr_addr == s1_addr));
  assign s2_keep_next = s2_keep & ~(wr_go & (wr_addr == s2_addr));

  always @* begin
    for (i = 0; i < QUEUE; i = i + 1) begin
      queue_overwritten[i] = wr_go & (wr_addr == queue_addr[i*AW+:AW]);
    end
  end

  // stage registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
      s0_scrub <= 1'b0;
      s0_hit   <= 1'b0;
      s0_addr  <= {AW{1'b0}};
      s0_bank  <= {BANK_W{1'b0}};
      s1_valid <= 1'b0;
      s1_scrub <= 1'b0;
      s1_keep  <= 1'b0;
      s1_hit   <= 1'b0;
      s1_addr  <= {AW{1'b0}};
      s1_bank  <= {BANK_W{1'b0}};
      s2_valid <= 1'b0;
      s2_scrub <= 1'b0;
      s2_hit   <= 1'b0;
      s2_keep  <= 1'b0;
      s2_addr  <= {AW{1'b0}};
      s2_bank  <= {BANK_W{1'b0}};
    end else begin
      s0_valid <= take;
      s0_scrub <= take_scrub;
      s0_hit   <= take_hit;
      s0_addr  <= take_addr;
      s0_bank  <= take_bank;
      s1_valid <= s0_valid;
      s1_scrub <= s0_scrub;
      s1_keep  <= s0_keep;
      s1_hit   <= s0_hit;
      s1_addr  <= s0_addr;
      s1_bank  <= s0_bank;
      s2_valid <= s1_valid;
      s2_scrub <= s1_scrub;
      s2_hit   <= s1_hit;
      s2_keep  <= s1_keep_next;
      s2_addr  <= s1_addr;
      s2_bank  <= s1_bank;
    end
  end

  assign s1_word = bank_rdata[s1_bank*WORD_W+:WORD_W];

  // The syndrome is worked out a stage early and registered, because the
  // part flags leave the table in the decode cycle and come back as word
  // flags. The flags are then classified from the registered syndrome alone,
  // by a decoder with zero data, and the full decoder only corrects the data.
  sur_ecc_enc #(
      .DATA_W(DATA_W)
  ) syndrome_encoder (
      .data (s1_word[DATA_W-1:0]),
      .check(s1_check)
  );

  always @(posedge clk) begin
    s2_word          <= s1_word;
    s2_syndrome_word <= s1_check ^ s1_word[WORD_W-1:DATA_W];
  end

  // decode
  sur_ecc_dec #(
      .DATA_W(DATA_W)
  ) scrub_decoder (
      .data       (s2_word[DATA_W-1:0]),
      .check      (s2_word[WORD_W-1:DATA_W]),
      .data_fixed (s2_fixed),
      .syndrome   (unused_syndrome),
      .lane_single(unused_lane_flags[0+:LANES]),
      .lane_double(unused_lane_flags[LANES+:LANES]),
      .single     (unused_single),
      .double     (unused_double)
  );

  sur_ecc_dec #(
      .DATA_W(DATA_W)
  ) flag_decoder (
      .data       ({DATA_W{1'b0}}),
      .check      (s2_syndrome_word),
      .data_fixed (unused_flip),
      .syndrome   (s2_syndrome),
      .lane_single(unused_flag_lanes[0+:LANES]),
      .lane_double(unused_flag_lanes[LANES+:LANES]),
      .single     (s2_single),
      .double     (s2_double)
  );

  // A buffer hit never read the bank, so it is reported clean and never
  // rewritten. Only the scrub reports and corrects, and the second walk
  // raises no part flags.
  assign s2_read = s2_valid & ~s2_hit;
  assign part_single = s2_read & s2_scrub & s2_single & ~s2_double;
  assign part_double = s2_read & s2_scrub & s2_double;
  assign s2_correct = s2_scrub & word_single & ~word_double;
  assign s2_rewrite = s2_read & rewrite & ~s2_double;
  assign s2_writeback = s2_keep_next & (s2_rewrite | s2_correct);
  assign walk_data = s2_fixed;

  // Without reports every part of a single word is written back, also a
  // clean one, so the tables of a word keep the same bank use.
  assign s2_error = REPORT_ON ? (part_single | part_double) : (s2_read & s2_keep_next & s2_correct);
  assign s2_push = s2_error | s2_rewrite & s2_keep_next;

  // The second walk rewrites a word with its error in place: the stored bits
  // differ from the new data as they did from the corrected data, and the
  // check bits take the old syndrome at write-back, so a read finds the same
  // error and corrects it to the new data.
  assign s2_data = !s2_rewrite ? s2_fixed : s2_scrub ? rewrite_data : rewrite_data ^ s2_word[DATA_W-1:0] ^ s2_fixed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid    <= 1'b0;
      result_addr     <= {AW{1'b0}};
      result_single   <= 1'b0;
      result_double   <= 1'b0;
      result_syndrome <= {CHECK_W{1'b0}};
    end else begin
      result_valid    <= s2_valid & s2_scrub;
      result_addr     <= s2_addr;
      result_single   <= s2_valid & s2_scrub & ~s2_hit & s2_single;
      result_double   <= s2_valid & s2_scrub & ~s2_hit & s2_double;
      result_syndrome <= {CHECK_W{s2_valid & s2_scrub & ~s2_hit}} & s2_syndrome;
    end
  end

  // queue head
  assign head_overwritten = queue_overwritten[head];
  assign report_valid = REPORT_ON & queue_valid[head] & queue_report[head];
  assign report_addr = queue_addr[head*AW+:AW];
  assign report_double = queue_double[head];
  assign report_syndrome = queue_syndrome[head*CHECK_W+:CHECK_W];
  assign wb_valid = queue_valid[head] & queue_writeback[head] & ~head_overwritten;
  assign wb_row = queue_addr[head*AW+BANK_W+:AW-BANK_W];
  assign wb_bank = queue_bank[head*BANK_W+:BANK_W];
  assign head_done        = queue_valid[head]
                          & (~REPORT_ON | ~queue_report[head] | report_grant)
                          & (~queue_writeback[head] | wb_grant | head_overwritten);

  sur_ecc_enc #(
      .DATA_W(DATA_W)
  ) writeback_encoder (
      .data (queue_data[head*DATA_W+:DATA_W]),
      .check(wb_check)
  );

  assign wb_error = {CHECK_W{queue_keep_error[head]}} & queue_syndrome[head*CHECK_W+:CHECK_W];
  assign wb_word = {wb_check ^ wb_error, queue_data[head*DATA_W+:DATA_W]};

  // Every scrub in flight may still push, so a new one is taken only while
  // the queue has room for all of them.
  assign in_flight = {{(COUNT_W - 1) {1'b0}}, s0_valid} + {{(COUNT_W - 1) {1'b0}}, s1_valid}
                   + {{(COUNT_W - 1) {1'b0}}, s2_valid};
  assign room = (count + in_flight) <= QUEUE_LAST;

  // The head leaves late, behind the report port and the bank grants, so it
  // only picks one of the counts worked out ahead.
  always @* begin
    case ({
      s2_push, head_done
    })
      2'b10:   count_next = count + 1'b1;
      2'b01:   count_next = count - 1'b1;
      default: count_next = count;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid      <= {QUEUE{1'b0}};
      queue_report     <= {QUEUE{1'b0}};
      queue_writeback  <= {QUEUE{1'b0}};
      queue_double     <= {QUEUE{1'b0}};
      queue_keep_error <= {QUEUE{1'b0}};
      queue_addr       <= {QUEUE * AW{1'b0}};
      queue_bank       <= {QUEUE * BANK_W{1'b0}};
      queue_syndrome   <= {QUEUE * CHECK_W{1'b0}};
      head             <= {PTR_W{1'b0}};
      tail             <= {PTR_W{1'b0}};
      count            <= {COUNT_W{1'b0}};
    end else begin
      queue_writeback <= queue_writeback & ~queue_overwritten;
      if (report_grant) begin
        queue_report[head] <= 1'b0;
      end
      if (head_done) begin
        queue_valid[head]     <= 1'b0;
        queue_writeback[head] <= 1'b0;
        head                  <= head + 1'b1;
      end
      if (s2_push) begin
        queue_valid[tail]                     <= 1'b1;
        queue_report[tail]                    <= s2_error;
        queue_writeback[tail]                 <= s2_writeback;
        queue_double[tail]                    <= part_double;
        queue_keep_error[tail]                <= ~s2_scrub;
        queue_addr[tail*AW+:AW]               <= s2_addr;
        queue_bank[tail*BANK_W+:BANK_W]       <= s2_bank;
        queue_syndrome[tail*CHECK_W+:CHECK_W] <= s2_syndrome;
        tail                                  <= tail + 1'b1;
      end
      count <= count_next;
    end
  end

  always @(posedge clk) begin
    if (s2_push) begin
      queue_data[tail*DATA_W+:DATA_W] <= s2_data;
    end
  end

endmodule
