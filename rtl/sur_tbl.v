// One-read one-write table on four one-port banks
//
// An XOR fold of the address picks one of four banks, so a read and a write
// land in different banks three times out of four on random keys. A write that
// loses its bank to the read, or whose address is already parked, goes into a
// coalescing write buffer that reads are merged with and that drains into idle
// banks. The bank ports are registered, so every bank access happens one
// cycle after it is granted. Reads return corrected data three cycles after
// the request, with the buffer lookup and bank grant in the first cycle, the
// bank access in the second and the merge and decode in the third. With
// scrub_en the table walks its own addresses through idle banks, and after
// reset an init sweep writes every word to zero. Tables that hold the parts of
// one word walk together: each takes its address only with scrub_join, and the
// write-back follows the flags of the whole word on scrub_word_*. With walk_en
// high and scrub_en low, a second walk with its own position reads through the
// same port without reporting, so that the owner can rewrite words (rewrite).
module sur_tbl (
  clk,
  rst_n,
  rd_en,
  rd_addr,
  rd_valid,
  rd_data,
  rd_single,
  rd_double,
  wr_en,
  wr_addr,
  wr_data,
  scrub_en,
  scrub_hold,
  scrub_lap,
  scrub_ready,
  scrub_join,
  scrub_part_single,
  scrub_part_double,
  scrub_word_single,
  scrub_word_double,
  scrub_valid,
  scrub_result_addr,
  scrub_single,
  scrub_double,
  scrub_syndrome,
  walk_en,
  walk_data,
  rewrite,
  rewrite_data,
  err_valid,
  err_addr,
  err_double,
  err_syndrome,
  err_scrub,
  stall_req,
  init_done
);

  parameter DEPTH = 16384;
  parameter DATA_W = 128;
  parameter BUF_DEPTH = 32;
  parameter LATE_WRITES = 14;
  // 0: scrub findings leave on the result port only, not on err_*
  parameter SCRUB_REPORTS = 1;
  // 1: the table joins no walk and has no second walk, so scrub_join,
  // scrub_word_*, walk_en, rewrite and rewrite_data may be left open
  parameter SCRUB_ALONE = 0;

  localparam AW = $clog2(DEPTH);
  localparam LANES = (DATA_W + 63) / 64;

  input clk;
  input rst_n;

  // read port
  input rd_en;
  input [AW-1:0] rd_addr;
  output rd_valid;
  output [DATA_W-1:0] rd_data;
  output rd_single;
  output rd_double;

  // write port
  input wr_en;
  input [AW-1:0] wr_addr;
  input [DATA_W-1:0] wr_data;

  // scrub walk: scrub_hold keeps scrub reports and new scrub reads back while
  // the unit's report queue holds its share of scrub findings, and scrub_lap
  // pulses when the walk has taken its last address
  input scrub_en;
  input scrub_hold;
  output scrub_lap;
  // A table on its own sets SCRUB_ALONE, or ties scrub_join high and its part
  // flags to its word flags.
  output scrub_ready;
  input scrub_join;
  output scrub_part_single;
  output scrub_part_double;
  input scrub_word_single;
  input scrub_word_double;
  // result of every scrub read
  output scrub_valid;
  output [AW-1:0] scrub_result_addr;
  output scrub_single;
  output scrub_double;
  output [8*LANES-1:0] scrub_syndrome;

  // Second walk and owner rewrites. walk_data is the decoded word of either
  // walk in its decode cycle, and rewrite in that cycle writes rewrite_data
  // back as a scrub write-back.
  input walk_en;
  output [DATA_W-1:0] walk_data;
  input rewrite;
  input [DATA_W-1:0] rewrite_data;

  // error reports, of operation reads and (err_scrub) of scrub reads
  output err_valid;
  output [AW-1:0] err_addr;
  output err_double;
  output [8*LANES-1:0] err_syndrome;
  output err_scrub;

  output stall_req;
  output init_done;

  localparam BANKS = 4;
  localparam BANK_W = 2;
  localparam ROW_W = AW - BANK_W;
  localparam BANK_DEPTH = (DEPTH + BANKS - 1) / BANKS;
  localparam SLICES = (AW + 1) / 2;
  localparam CHECK_W = 8 * LANES;
  localparam WORD_W = DATA_W + CHECK_W;
  localparam LAST = BANK_DEPTH - 1;
  localparam [ROW_W-1:0] LAST_ROW = LAST[ROW_W-1:0];

  // At most one write is parked per cycle, so the buffer holds exactly
  // STALL_LEVEL entries in the cycle that stall_req first shows. Reads can
  // keep a bank from draining, so we leave room for LATE_WRITES writes after
  // that cycle plus the one in it, whichever way the caller counts it.
  localparam STALL_MARGIN = 1;
  localparam STALL_LEVEL = BUF_DEPTH - LATE_WRITES - STALL_MARGIN;

  // XOR fold of the 2-bit address slices. The row is the address above the
  // low slice, so the low slice is recovered from bank and row.
  function [BANK_W-1:0] bank_of;
    input [AW-1:0] address;
    reg [2*SLICES-1:0] padded;
    integer s;
    begin
      padded         = {2 * SLICES{1'b0}};
      padded[AW-1:0] = address;
      bank_of        = {BANK_W{1'b0}};
      for (s = 0; s < SLICES; s = s + 1) begin
        bank_of = bank_of ^ padded[2*s+:2];
      end
    end
  endfunction

  function [BANKS-1:0] bank_select;
    input [BANK_W-1:0] bank;
    begin
      bank_select       = {BANKS{1'b0}};
      bank_select[bank] = 1'b1;
    end
  endfunction

  // init sweep
  reg  [       ROW_W-1:0] init_row;
  reg                     init_done_q;
  wire                    init_active;
  wire [     CHECK_W-1:0] init_check;
  wire [      WORD_W-1:0] init_word;

  // request stage
  wire                    rd_go;
  wire                    wr_go;
  wire [      BANK_W-1:0] rd_bank;
  wire [      BANK_W-1:0] wr_bank;
  wire [      BANK_W-1:0] scrub_bank;
  wire [       ROW_W-1:0] rd_row;
  wire [       ROW_W-1:0] wr_row;
  wire [       ROW_W-1:0] scrub_row;
  wire [     CHECK_W-1:0] wr_check;
  wire [      WORD_W-1:0] wr_word;
  wire                    rd_hit;
  wire [      WORD_W-1:0] rd_hit_word;
  wire                    wr_hit;
  wire                    wr_park;
  wire                    scrub_req;
  reg  [          AW-1:0] scrub_addr;
  reg  [          AW-1:0] parked_addr;
  reg                     scrub_mode_q;
  wire                    walk_on;
  wire                    walk_swap;
  reg                     scrub_lap_q;
  wire                    scrub_hit;
  wire                    scrub_room;
  wire                    scrub_ready_now;
  wire                    scrub_take;
  wire                    stall;

  // walk partners and owner
  wire                    walk_joined;
  wire                    word_single;
  wire                    word_double;
  wire                    second_walk;
  wire                    rewrite_go;
  wire [      DATA_W-1:0] rewrite_word;

  // bank use in the request cycle
  wire [       BANKS-1:0] rd_select;
  wire [       BANKS-1:0] wr_select;
  wire [       BANKS-1:0] wr_wants;
  wire [       BANKS-1:0] wb_select;
  wire [       BANKS-1:0] scrub_select;
  wire                    scrub_want;
  wire [       BANKS-1:0] scrub_asks;
  wire                    scrub_rd_clash;
  wire                    scrub_wr_clash;
  wire                    scrub_rd_hit;
  wire                    scrub_wr_hit;
  wire                    scrub_bank_free;
  wire [       BANKS-1:0] bank_read;
  wire [       BANKS-1:0] bank_write;
  wire [       BANKS-1:0] drain_ready;
  wire [       BANKS-1:0] bank_drain;
  wire [       BANKS-1:0] bank_writeback;
  // The bank pins take the scrub read from scrub_asks, ahead of the idle
  // check, so bank_scrub only names the grant for the bound assertions.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       BANKS-1:0] bank_scrub;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ BANKS*ROW_W-1:0] drain_row;
  wire [BANKS*WORD_W-1:0] drain_word;
  wire [BANKS*WORD_W-1:0] bank_rdata;

  // scrub write-back and reports
  wire                    wb_valid;
  wire [       ROW_W-1:0] wb_row;
  wire [      BANK_W-1:0] wb_bank;
  wire [      WORD_W-1:0] wb_word;
  wire                    report_valid;
  wire [          AW-1:0] report_addr;
  wire                    report_double;
  wire [     CHECK_W-1:0] report_syndrome;
  wire                    report_grant;

  // read pipeline
  reg                     rd0_valid;
  reg                     rd0_hit;
  reg  [      BANK_W-1:0] rd0_bank;
  reg  [          AW-1:0] rd0_addr;
  reg  [      WORD_W-1:0] rd0_hit_word;
  reg                     rd1_valid;
  reg                     rd1_hit;
  reg  [      BANK_W-1:0] rd1_bank;
  reg  [          AW-1:0] rd1_addr;
  reg  [      WORD_W-1:0] rd1_hit_word;
  wire [      WORD_W-1:0] rd1_word;
  wire [      DATA_W-1:0] rd1_fixed;
  wire [     CHECK_W-1:0] rd1_syndrome;
  wire                    rd1_single;
  wire                    rd1_double;
  wire [     2*LANES-1:0] unused_lane_flags;
  wire                    rd1_error;

  // outputs
  reg                     rd_valid_q;
  reg  [      DATA_W-1:0] rd_data_q;
  reg                     rd_single_q;
  reg                     rd_double_q;
  reg                     err_valid_q;
  reg                     err_scrub_q;
  reg  [          AW-1:0] err_addr_q;
  reg                     err_double_q;
  reg  [     CHECK_W-1:0] err_syndrome_q;

  // init sweep
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_row    <= {ROW_W{1'b0}};
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      if (init_row == LAST_ROW) begin
        init_done_q <= 1'b1;
      end else begin
        init_row <= init_row + 1'b1;
      end
    end
  end

  assign init_active = ~init_done_q;

  sur_ecc_enc #(
      .DATA_W(DATA_W)
  ) init_encoder (
      .data ({DATA_W{1'b0}}),
      .check(init_check)
  );

  assign init_word = {init_check, {DATA_W{1'b0}}};

  // Scrub walk and second walk, each from address 0 up and round again.
  // Whichever runs holds its position in scrub_addr and the other waits in
  // parked_addr, so the walk address stays a plain register. A change of
  // walk swaps the two and takes no address in that cycle.
  localparam [31:0] LAST_WORD = DEPTH - 1;
  localparam [AW-1:0] LAST_ADDR = LAST_WORD[AW-1:0];

  // walk partners and owner, or the table's own flags when it is alone
  generate
    if (SCRUB_ALONE) begin : gen_alone
      // left open by the instance
      wire unused_open = scrub_join ^ scrub_word_single ^ scrub_word_double ^ walk_en ^ rewrite ^ (|rewrite_data);

      assign walk_joined  = 1'b1;
      assign word_single  = scrub_part_single;
      assign word_double  = scrub_part_double;
      assign second_walk  = 1'b0;
      assign rewrite_go   = 1'b0;
      assign rewrite_word = {DATA_W{1'b0}};
    end else begin : gen_shared
      assign walk_joined  = scrub_join;
      assign word_single  = scrub_word_single;
      assign word_double  = scrub_word_double;
      assign second_walk  = walk_en;
      assign rewrite_go   = rewrite;
      assign rewrite_word = rewrite_data;
    end
  endgenerate

  assign walk_on   = scrub_en | second_walk;
  assign walk_swap = walk_on & (scrub_en != scrub_mode_q);
  assign scrub_req = walk_on & ~walk_swap & ~scrub_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_addr   <= {AW{1'b0}};
      parked_addr  <= {AW{1'b0}};
      scrub_mode_q <= 1'b1;
      scrub_lap_q  <= 1'b0;
    end else begin
      scrub_lap_q <= scrub_take & scrub_mode_q & (scrub_addr == LAST_ADDR);
      if (walk_swap) begin
        scrub_addr   <= parked_addr;
        parked_addr  <= scrub_addr;
        scrub_mode_q <= scrub_en;
      end else if (scrub_take) begin
        scrub_addr <= (scrub_addr == LAST_ADDR) ? {AW{1'b0}} : scrub_addr + 1'b1;
      end
    end
  end

  // request decode
  assign rd_go      = rd_en & init_done_q;
  assign wr_go      = wr_en & init_done_q;
  assign rd_bank    = bank_of(rd_addr);
  assign wr_bank    = bank_of(wr_addr);
  assign scrub_bank = bank_of(scrub_addr);
  assign rd_row     = rd_addr[AW-1:BANK_W];
  assign wr_row     = wr_addr[AW-1:BANK_W];
  assign scrub_row  = scrub_addr[AW-1:BANK_W];

  sur_ecc_enc #(
      .DATA_W(DATA_W)
  ) write_encoder (
      .data (wr_data),
      .check(wr_check)
  );

  assign wr_word = {wr_check, wr_data};

  // write buffer
  sur_tbl_wbuf #(
      .AW         (AW),
      .WORD_W     (WORD_W),
      .BUF_DEPTH  (BUF_DEPTH),
      .STALL_LEVEL(STALL_LEVEL),
      .BANKS      (BANKS),
      .BANK_W     (BANK_W)
  ) wbuf (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_lookup   (rd_go),
      .rd_addr     (rd_addr),
      .rd_bank     (rd_bank),
      .rd_hit      (rd_hit),
      .rd_word     (rd_hit_word),
      .wr_lookup   (wr_go),
      .wr_addr     (wr_addr),
      .wr_bank     (wr_bank),
      .wr_word     (wr_word),
      .wr_hit      (wr_hit),
      .wr_park     (wr_park),
      .scrub_lookup(scrub_req & init_done_q),
      .scrub_addr  (scrub_addr),
      .scrub_bank  (scrub_bank),
      .scrub_hit   (scrub_hit),
      .scrub_rd_hit(scrub_rd_hit),
      .scrub_wr_hit(scrub_wr_hit),
      .drain_ready (drain_ready),
      .drain_grant (bank_drain),
      .drain_row   (drain_row),
      .drain_word  (drain_word),
      .stall       (stall)
  );

  // Bank arbitration in priority order: the read, the direct write, one
  // drain, the scrub write-back, then the scrub read. A read that hits the
  // buffer leaves its bank to the others. The buffer lookups settle last, so
  // every bank pin below takes the hits in its last one or two gates.
  assign rd_select = {BANKS{rd_go}} & bank_select(rd_bank);
  assign wr_select = {BANKS{wr_go}} & bank_select(wr_bank);
  assign wb_select = {BANKS{wb_valid}} & bank_select(wb_bank);
  assign scrub_select = bank_select(scrub_bank);
  assign bank_read = rd_select & {BANKS{~rd_hit}};
  assign wr_wants = wr_select & {BANKS{~wr_hit}};
  assign wr_park = |(bank_read & wr_wants);
  assign bank_write = wr_wants & ~bank_read;
  assign bank_drain = drain_ready & ~bank_read & ~bank_write;
  assign bank_writeback = wb_select & ~bank_read & ~wr_wants & ~drain_ready;

  // The scrub read needs its bank idle, which it is unless the read or the
  // write takes it, or it drains or writes back. The bank compares and the
  // buffer hits are made apart from those of the bank pins, whose selects
  // drive every word bit, because scrub_ready leaves the table in the same
  // cycle.
  assign scrub_want = scrub_req & init_done_q & scrub_room;
  assign scrub_rd_clash = rd_go & (rd_bank == scrub_bank);
  assign scrub_wr_clash = wr_go & (wr_bank == scrub_bank);
  assign scrub_bank_free = ~drain_ready[scrub_bank] & ~wb_select[scrub_bank]
                         & ~(scrub_rd_clash & ~scrub_rd_hit) & ~(scrub_wr_clash & ~scrub_wr_hit);
  assign scrub_ready_now = scrub_want & (scrub_hit | scrub_bank_free);
  assign scrub_take = scrub_ready_now & walk_joined;
  assign scrub_asks = {BANKS{scrub_want & walk_joined & ~scrub_hit}} & scrub_select;
  assign bank_scrub = {BANKS{scrub_take & ~scrub_hit}} & scrub_select;

  // banks
  genvar g;
  generate
    for (g = 0; g < BANKS; g = g + 1) begin : gen_bank
      wire              queued;
      wire              enable;
      wire              write;
      wire [ ROW_W-1:0] queued_row;
      wire [ ROW_W-1:0] row;
      wire [WORD_W-1:0] queued_word;
      wire [WORD_W-1:0] word;

      // A bank that neither the read nor the write takes serves the init
      // sweep, its drain, the write-back or the scrub read, one at a time.
      // The scrub read is taken only in a bank that none of the others use,
      // so its enable needs no check of them.
      assign queued = drain_ready[g] | wb_select[g];
      assign enable = init_active | bank_read[g] | wr_wants[g] | queued | scrub_asks[g];
      assign write = init_active | ~bank_read[g] & (wr_wants[g] | queued);

      assign queued_row  = init_active ? init_row
                         : drain_ready[g] ? drain_row[g*ROW_W +: ROW_W]
                         : wb_select[g] ? wb_row : scrub_row;
      assign row = bank_read[g] ? rd_row : wr_wants[g] ? wr_row : queued_row;

      // The word matters only on a write, so a bank that reads may take the
      // word of the write it refuses.
      assign queued_word = init_active ? init_word : drain_ready[g] ? drain_word[g*WORD_W+:WORD_W] : wb_word;
      assign word = wr_wants[g] ? wr_word : queued_word;

      sur_ram_sp #(
          .DEPTH   (BANK_DEPTH),
          .WIDTH   (WORD_W),
          .REG_PINS(1)
      ) ram (
          .clk  (clk),
          .en   (enable),
          .we   (write),
          .addr (row),
          .wdata(word),
          .rdata(bank_rdata[g*WORD_W+:WORD_W])
      );
    end
  endgenerate

`ifndef SYNTHESIS
  // Error injection for the testbench: flips stored bits of the word at a
  // logical address in whichever bank holds it. A word parked in the write
  // buffer is not touched. The task returns once the bank has queued the flip,
  // so calls may follow one another in one time step.
  integer inject_bank;
  integer inject_row;
  integer inject_bit_a;
  integer inject_bit_b;
  event   inject_now;
  reg     inject_pending;

  initial inject_pending = 1'b0;

  task inject;
    input integer address;
    input integer bit_a;
    input integer bit_b;
    begin
      inject_bank    = {30'd0, bank_of(address[AW-1:0])};
      inject_row     = address >> BANK_W;
      inject_bit_a   = bit_a;
      inject_bit_b   = bit_b;
      inject_pending = 1'b1;
      ->inject_now;
      wait (!inject_pending);
    end
  endtask

  generate
    for (g = 0; g < BANKS; g = g + 1) begin : gen_inject
      always @(inject_now) begin
        if (inject_bank == g) begin
          gen_bank[g].ram.inject(inject_row, inject_bit_a, inject_bit_b);
          inject_pending = 1'b0;
        end
      end
    end
  endgenerate

  // Read-back for testbenches: the corrected data at a logical address, with
  // the flags its check bits give, as a read would see it with no operation
  // in flight. Call it on a quiet table.
  integer peek_bank;
  integer peek_row;
  reg [WORD_W-1:0] peek_word;
  reg peek_pending;
  event peek_now;
  wire [DATA_W-1:0] peek_fixed;
  wire [CHECK_W-1:0] unused_peek_syndrome;
  wire [2*LANES-1:0] unused_peek_lanes;
  wire peek_single;
  wire peek_double;

  initial peek_pending = 1'b0;

  sur_ecc_dec #(
      .DATA_W(DATA_W)
  ) u_peek_dec (
      .data       (peek_word[DATA_W-1:0]),
      .check      (peek_word[WORD_W-1:DATA_W]),
      .data_fixed (peek_fixed),
      .syndrome   (unused_peek_syndrome),
      .lane_single(unused_peek_lanes[0+:LANES]),
      .lane_double(unused_peek_lanes[LANES+:LANES]),
      .single     (peek_single),
      .double     (peek_double)
  );

  // A word parked in the write buffer is newer than its bank's copy.
  task peek;
    input integer address;
    output [DATA_W-1:0] data;
    output single_error;
    output double_error;
    integer entry;
    reg parked;
    begin
      parked = 1'b0;
      for (entry = 0; entry < BUF_DEPTH; entry = entry + 1) begin
        if (wbuf.entry_valid[entry] && wbuf.entry_addr[entry*AW+:AW] == address[AW-1:0]) begin
          peek_word = wbuf.entry_word[entry*WORD_W+:WORD_W];
          parked    = 1'b1;
        end
      end
      if (!parked) begin
        peek_bank    = {30'd0, bank_of(address[AW-1:0])};
        peek_row     = address >> BANK_W;
        peek_pending = 1'b1;
        ->peek_now;
        wait (!peek_pending);
      end
      #0;
      data         = peek_fixed;
      single_error = peek_single;
      double_error = peek_double;
    end
  endtask

  generate
    for (g = 0; g < BANKS; g = g + 1) begin : gen_peek
      always @(peek_now) begin
        if (peek_bank == g) begin
          gen_bank[g].ram.peek(peek_row, peek_word);
          peek_pending = 1'b0;
        end
      end
    end
  endgenerate

  task peek_data;
    input integer address;
    output [DATA_W-1:0] data;
    reg unused_single;
    reg unused_double;
    begin
      peek(address, data, unused_single, unused_double);
    end
  endtask
`endif

  // Read stages 0 and 1: bank grant with the buffer lookup, then the bank
  // access. An entry still hits in the cycle of its drain and its word is in
  // the bank from the next access on, so a read finds every earlier write in
  // the buffer or in the bank.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd0_valid <= 1'b0;
      rd0_hit   <= 1'b0;
      rd0_bank  <= {BANK_W{1'b0}};
      rd0_addr  <= {AW{1'b0}};
      rd1_valid <= 1'b0;
      rd1_hit   <= 1'b0;
      rd1_bank  <= {BANK_W{1'b0}};
      rd1_addr  <= {AW{1'b0}};
    end else begin
      rd0_valid <= rd_go;
      rd0_hit   <= rd_hit;
      rd0_bank  <= rd_bank;
      rd0_addr  <= rd_addr;
      rd1_valid <= rd0_valid;
      rd1_hit   <= rd0_hit;
      rd1_bank  <= rd0_bank;
      rd1_addr  <= rd0_addr;
    end
  end

  always @(posedge clk) begin
    rd0_hit_word <= rd_hit_word;
    rd1_hit_word <= rd0_hit_word;
  end

  // read stage 2: bank mux, buffer merge and decode
  assign rd1_word = rd1_hit ? rd1_hit_word : bank_rdata[rd1_bank*WORD_W+:WORD_W];

  sur_ecc_dec #(
      .DATA_W(DATA_W)
  ) read_decoder (
      .data       (rd1_word[DATA_W-1:0]),
      .check      (rd1_word[WORD_W-1:DATA_W]),
      .data_fixed (rd1_fixed),
      .syndrome   (rd1_syndrome),
      .lane_single(unused_lane_flags[0+:LANES]),
      .lane_double(unused_lane_flags[LANES+:LANES]),
      .single     (rd1_single),
      .double     (rd1_double)
  );

  // Every error leaves a nonzero syndrome, so the report port is claimed from
  // the syndrome alone. That keeps the decoder's classification off the path
  // into the scrub queue.
  assign rd1_error = rd1_valid & (|rd1_syndrome);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q  <= 1'b0;
      rd_single_q <= 1'b0;
      rd_double_q <= 1'b0;
    end else begin
      rd_valid_q  <= rd1_valid;
      rd_single_q <= rd1_valid & rd1_single;
      rd_double_q <= rd1_valid & rd1_double;
    end
  end

  always @(posedge clk) begin
    rd_data_q <= rd1_fixed;
  end

  // scrub
  sur_tbl_scrub #(
      .AW     (AW),
      .REPORTS(SCRUB_REPORTS),
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W),
      .BANKS  (BANKS),
      .BANK_W (BANK_W)
  ) scrub (
      .clk            (clk),
      .rst_n          (rst_n),
      .take           (scrub_take),
      .take_scrub     (scrub_mode_q),
      .take_hit       (scrub_hit),
      .take_addr      (scrub_addr),
      .take_bank      (scrub_bank),
      .room           (scrub_room),
      .wr_go          (wr_go),
      .wr_addr        (wr_addr),
      .bank_rdata     (bank_rdata),
      .result_valid   (scrub_valid),
      .result_addr    (scrub_result_addr),
      .result_single  (scrub_single),
      .result_double  (scrub_double),
      .result_syndrome(scrub_syndrome),
      .part_single    (scrub_part_single),
      .part_double    (scrub_part_double),
      .word_single    (word_single),
      .word_double    (word_double),
      .walk_data      (walk_data),
      .rewrite        (rewrite_go),
      .rewrite_data   (rewrite_word),
      .wb_valid       (wb_valid),
      .wb_row         (wb_row),
      .wb_bank        (wb_bank),
      .wb_word        (wb_word),
      .wb_grant       (|bank_writeback),
      .report_valid   (report_valid),
      .report_addr    (report_addr),
      .report_double  (report_double),
      .report_syndrome(report_syndrome),
      .report_grant   (report_grant)
  );

  // Error reports. An operation read takes the port, and scrub errors wait in
  // the scrub queue for a cycle without one and without scrub_hold.
  assign report_grant = report_valid & ~rd1_error & ~scrub_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q    <= 1'b0;
      err_scrub_q    <= 1'b0;
      err_addr_q     <= {AW{1'b0}};
      err_double_q   <= 1'b0;
      err_syndrome_q <= {CHECK_W{1'b0}};
    end else begin
      err_valid_q    <= rd1_error | report_grant;
      err_scrub_q    <= report_grant;
      err_addr_q     <= rd1_error ? rd1_addr : report_addr;
      err_double_q   <= rd1_error ? rd1_double : report_double;
      err_syndrome_q <= rd1_error ? rd1_syndrome : report_syndrome;
    end
  end

  assign rd_valid     = rd_valid_q;
  assign rd_data      = rd_data_q;
  assign rd_single    = rd_single_q;
  assign rd_double    = rd_double_q;
  assign err_valid    = err_valid_q;
  assign err_addr     = err_addr_q;
  assign err_double   = err_double_q;
  assign err_syndrome = err_syndrome_q;
  assign err_scrub    = err_scrub_q;
  assign scrub_lap    = scrub_lap_q;
  assign scrub_ready  = scrub_ready_now;
  assign stall_req    = stall;
  assign init_done    = init_done_q;

endmodule
