// Coalescing write buffer of sur_tbl
//
// Parked writes sit in flop entries with a CAM on the address, one entry per
// address. The read, the write and the scrub each look the buffer up every
// cycle, and a write that hits an entry rewrites it. Each bank has a one-hot
// drain register that holds the entry it offers, picked a cycle ahead in
// round-robin order, with a copy of that entry's address. The stall request is
// registered from the occupancy that the next cycle will see.
module sur_tbl_wbuf #(
    parameter AW          = 14,
    parameter WORD_W      = 144,
    parameter BUF_DEPTH   = 32,
    parameter STALL_LEVEL = 17,
    parameter BANKS       = 4,
    parameter BANK_W      = 2
) (
  clk,
  rst_n,
  rd_lookup,
  rd_addr,
  rd_bank,
  rd_hit,
  rd_word,
  wr_lookup,
  wr_addr,
  wr_bank,
  wr_word,
  wr_hit,
  wr_park,
  scrub_lookup,
  scrub_addr,
  scrub_bank,
  scrub_hit,
  scrub_rd_hit,
  scrub_wr_hit,
  drain_ready,
  drain_grant,
  drain_row,
  drain_word,
  stall
);

  input clk;
  input rst_n;

  // read lookup
  input rd_lookup;
  input [AW-1:0] rd_addr;
  input [BANK_W-1:0] rd_bank;
  output rd_hit;
  output [WORD_W-1:0] rd_word;

  // write lookup and update
  input wr_lookup;
  input [AW-1:0] wr_addr;
  input [BANK_W-1:0] wr_bank;
  input [WORD_W-1:0] wr_word;
  output wr_hit;
  input wr_park;

  // scrub lookup
  input scrub_lookup;
  input [AW-1:0] scrub_addr;
  input [BANK_W-1:0] scrub_bank;
  output scrub_hit;
  // the read and the write hit an entry of the scrub's bank
  output scrub_rd_hit;
  output scrub_wr_hit;

  // drain
  output [BANKS-1:0] drain_ready;
  input [BANKS-1:0] drain_grant;
  output [BANKS*(AW-BANK_W)-1:0] drain_row;
  output [BANKS*WORD_W-1:0] drain_word;

  output stall;

  localparam ROW_W = AW - BANK_W;
  localparam COUNT_W = $clog2(BUF_DEPTH + 1);
  localparam OUTCOMES = 4;
  localparam [2:0] BASE = BANKS;
  localparam STEPS = 8;

  // entries
  reg     [       BUF_DEPTH-1:0] entry_valid;
  reg     [    BUF_DEPTH*AW-1:0] entry_addr;
  reg     [ BUF_DEPTH*BANKS-1:0] entry_bank;
  reg     [BUF_DEPTH*WORD_W-1:0] entry_word;
  reg     [ BANKS*BUF_DEPTH-1:0] drain_last;
  reg     [           BANKS-1:0] drain_valid;
  reg     [ BANKS*BUF_DEPTH-1:0] drain_entry;
  reg     [        BANKS*AW-1:0] drain_addr;
  reg     [         COUNT_W-1:0] count;
  reg                            stall_q;

  // lookups
  reg     [       BUF_DEPTH-1:0] rd_match;
  reg     [       BUF_DEPTH-1:0] wr_match;
  reg     [       BUF_DEPTH-1:0] scrub_match;
  reg     [       BUF_DEPTH-1:0] in_scrub_bank;
  reg     [           BANKS-1:0] entry_banks;
  reg     [          WORD_W-1:0] rd_select;
  wire    [       BUF_DEPTH-1:0] rewritten;

  // banks of the read and the write
  reg     [           BANKS-1:0] rd_bank_select;
  reg     [           BANKS-1:0] wr_bank_select;

  // drain
  reg     [ BANKS*BUF_DEPTH-1:0] drain_after;
  reg     [       BUF_DEPTH-1:0] candidate;
  reg     [       BUF_DEPTH-1:0] upper;
  reg     [       BUF_DEPTH-1:0] pick;
  reg     [ BANKS*BUF_DEPTH-1:0] drain_pick;
  reg     [        BANKS*AW-1:0] drain_pick_addr;
  reg     [           BANKS-1:0] picked;
  reg     [           BANKS-1:0] drain_rewritten;
  reg     [           BANKS-1:0] taken;
  reg     [           BANKS-1:0] kept;
  reg     [    BANKS*WORD_W-1:0] drain_word_select;
  reg     [       BUF_DEPTH-1:0] drained;
  wire    [           BANKS-1:0] released;

  // allocation
  wire    [       BUF_DEPTH-1:0] free_entries;
  wire    [       BUF_DEPTH-1:0] lowest_free;
  wire                           any_free;
  wire    [       BUF_DEPTH-1:0] alloc;
  wire    [       BUF_DEPTH-1:0] load;

  // occupancy
  wire    [           STEPS-1:0] over;
  wire    [OUTCOMES*COUNT_W-1:0] outcome_count;
  wire    [        OUTCOMES-1:0] outcome_stall;
  wire    [                 1:0] outcome;

  integer                        i;
  integer                        b;

  // Bit i is set when any bit below i is set. A log-depth prefix OR keeps
  // the round-robin pick off a carry chain.
  function [BUF_DEPTH-1:0] below_any;
    input [BUF_DEPTH-1:0] bits;
    integer step;
    begin
      below_any = bits << 1;
      for (step = 1; step < BUF_DEPTH; step = step * 2) begin
        below_any = below_any | (below_any << step);
      end
    end
  endfunction

  function [BUF_DEPTH-1:0] lowest;
    input [BUF_DEPTH-1:0] bits;
    begin
      lowest = bits & ~below_any(bits);
    end
  endfunction

  function [2:0] ones;
    input [BANKS-1:0] bits;
    integer n;
    begin
      ones = 3'd0;
      for (n = 0; n < BANKS; n = n + 1) begin
        ones = ones + {2'b00, bits[n]};
      end
    end
  endfunction

  // address compare
  always @* begin
    for (i = 0; i < BUF_DEPTH; i = i + 1) begin
      rd_match[i]    = rd_lookup & entry_valid[i] & (entry_addr[i*AW+:AW] == rd_addr);
      wr_match[i]    = wr_lookup & entry_valid[i] & (entry_addr[i*AW+:AW] == wr_addr);
      scrub_match[i] = scrub_lookup & entry_valid[i] & (entry_addr[i*AW+:AW] == scrub_addr);
    end
  end

  assign rd_hit    = |rd_match;
  assign wr_hit    = |wr_match;
  assign scrub_hit = |scrub_match;
  assign rewritten = wr_match;

  // A hit in the scrub's bank stands for rd_hit or wr_hit wherever the read
  // or the write is in that bank. It has its own OR tree, away from the wide
  // loads of rd_hit and wr_hit, for scrub_ready.
  always @* begin
    for (i = 0; i < BUF_DEPTH; i = i + 1) begin
      entry_banks      = entry_bank[i*BANKS+:BANKS];
      in_scrub_bank[i] = entry_banks[scrub_bank];
    end
  end

  assign scrub_rd_hit = |(rd_match & in_scrub_bank);
  assign scrub_wr_hit = |(wr_match & in_scrub_bank);

  // read merge word
  always @* begin
    rd_select = {WORD_W{1'b0}};
    for (i = 0; i < BUF_DEPTH; i = i + 1) begin
      rd_select = rd_select | ({WORD_W{rd_match[i]}} & entry_word[i*WORD_W+:WORD_W]);
    end
  end

  assign rd_word = rd_select;

  always @* begin
    for (b = 0; b < BANKS; b = b + 1) begin
      rd_bank_select[b] = rd_lookup & (rd_bank == b[BANK_W-1:0]);
      wr_bank_select[b] = wr_lookup & (wr_bank == b[BANK_W-1:0]);
    end
  end

  // Next drain per bank, in round-robin order after the last pick. The entry
  // offered this cycle is left out of the pick, so an entry that drains now is
  // never offered again. The bank grant
  // arrives late and only chooses between the pick and the current offer at
  // the register: a refused offer stays, and a granted one gives way to the
  // pick. An entry that the write rewrote as it drained stays valid and can
  // be offered again.
  always @* begin
    drain_pick      = {BANKS * BUF_DEPTH{1'b0}};
    drain_pick_addr = {BANKS * AW{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      drain_after[b*BUF_DEPTH+:BUF_DEPTH] = below_any(drain_last[b*BUF_DEPTH+:BUF_DEPTH]);
      for (i = 0; i < BUF_DEPTH; i = i + 1) begin
        candidate[i] = entry_valid[i] & entry_bank[i*BANKS+b] & ~drain_entry[b*BUF_DEPTH+i];
      end
      upper = candidate & drain_after[b*BUF_DEPTH+:BUF_DEPTH];
      if (|upper) begin
        pick = lowest(upper);
      end else begin
        pick = lowest(candidate);
      end
      for (i = 0; i < BUF_DEPTH; i = i + 1) begin
        drain_pick_addr[b*AW+:AW] = drain_pick_addr[b*AW+:AW] | ({AW{pick[i]}} & entry_addr[i*AW+:AW]);
      end
      drain_pick[b*BUF_DEPTH+:BUF_DEPTH] = pick;
      picked[b]                          = |candidate;
    end
  end

  // The offered row comes from the address copy and the word from the entry
  // itself, through the registered one-hot drain_entry. A write that rewrites
  // the entry loads the entry, so the bank always takes its newest word. The
  // late bank grant then steers only the drain state and no register per word
  // bit. An offered entry stays valid and keeps its address, so the write
  // compares with the copy to see whether it rewrites the offer.
  always @* begin
    drain_word_select = {BANKS * WORD_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      for (i = 0; i < BUF_DEPTH; i = i + 1) begin
        drain_word_select[b*WORD_W +: WORD_W] = drain_word_select[b*WORD_W +: WORD_W]
                                              | ({WORD_W{drain_entry[b*BUF_DEPTH+i]}} & entry_word[i*WORD_W +: WORD_W]);
      end
      drain_rewritten[b] = wr_lookup & (drain_addr[b*AW+:AW] == wr_addr);
    end
  end

  assign drain_ready = drain_valid;
  assign drain_word  = drain_word_select;

  genvar g;
  generate
    for (g = 0; g < BANKS; g = g + 1) begin : gen_drain_row
      assign drain_row[g*ROW_W+:ROW_W] = drain_addr[g*AW+BANK_W+:ROW_W];
    end
  endgenerate

  // Drained entries are released, except one that the write of the same cycle
  // rewrites. That entry stays valid with the new word, so the bank takes the
  // old word now and the new one on a later drain.
  assign released = drain_grant & ~drain_rewritten;

  always @* begin
    drained = {BUF_DEPTH{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      drained  = drained | ({BUF_DEPTH{drain_grant[b]}} & drain_entry[b*BUF_DEPTH+:BUF_DEPTH]);
      taken[b] = picked[b] & (~drain_valid[b] | drain_grant[b]);
      kept[b]  = drain_valid[b] & ~taken[b] & ~released[b];
    end
  end

  // Allocation of the lowest free entry. The address, bank and word of a free
  // entry are never used, so the lowest free entry takes those of every write
  // and the late park decides only its valid bit.
  assign free_entries = ~entry_valid;
  assign lowest_free  = lowest(free_entries);
  assign any_free     = |free_entries;
  assign alloc        = {BUF_DEPTH{wr_park}} & lowest_free;
  assign load         = lowest_free | rewritten;

  // Occupancy and stall for each outcome of the read and write lookups, which
  // settle last, so the hits only pick one of four results. In each outcome
  // the read takes its bank on a miss, the write takes its bank on a miss and
  // parks if the read has it, and the other banks drain as the table grants
  // them. The stall is read off thresholds of the count register. The step
  // never passes BANKS + 1, but its three bits can name eight thresholds, so
  // all eight are built and no read of them can give x.
  generate
    for (g = 0; g < STEPS; g = g + 1) begin : gen_over
      localparam integer MARK = STALL_LEVEL + BANKS - g;

      if (MARK <= 0) begin : gen_low
        assign over[g] = 1'b1;
      end else if (MARK > BUF_DEPTH) begin : gen_high
        assign over[g] = 1'b0;
      end else begin : gen_mark
        localparam [31:0] COUNT_MARK = MARK;

        assign over[g] = (count >= COUNT_MARK[COUNT_W-1:0]);
      end
    end

    for (g = 0; g < OUTCOMES; g = g + 1) begin : gen_outcome
      localparam [31:0] HITS = g;

      wire [BANKS-1:0] rd_takes = HITS[0] ? {BANKS{1'b0}} : rd_bank_select;
      wire [BANKS-1:0] wr_takes = HITS[1] ? {BANKS{1'b0}} : wr_bank_select;
      wire [BANKS-1:0] grant = drain_valid & ~rd_takes & ~wr_takes;
      wire [      2:0] leaving = ones(grant & ~drain_rewritten);
      wire             parks = |(rd_takes & wr_takes) & any_free;
      wire [      2:0] step = BASE + {2'b00, parks} - leaving;

      assign outcome_count[g*COUNT_W+:COUNT_W] = count + {{(COUNT_W - 1) {1'b0}}, parks}
                                               - {{(COUNT_W - 3) {1'b0}}, leaving};
      assign outcome_stall[g] = over[step];
    end
  endgenerate

  assign outcome = {wr_hit, rd_hit};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= {BUF_DEPTH{1'b0}};
      drain_last  <= {BANKS * BUF_DEPTH{1'b0}};
      drain_valid <= {BANKS{1'b0}};
      drain_entry <= {BANKS * BUF_DEPTH{1'b0}};
      drain_addr  <= {BANKS * AW{1'b0}};
      count       <= {COUNT_W{1'b0}};
      stall_q     <= 1'b0;
    end else begin
      entry_valid <= (entry_valid & ~(drained & ~rewritten)) | alloc;
      for (b = 0; b < BANKS; b = b + 1) begin
        if (taken[b]) begin
          drain_valid[b]                      <= 1'b1;
          drain_entry[b*BUF_DEPTH+:BUF_DEPTH] <= drain_pick[b*BUF_DEPTH+:BUF_DEPTH];
          drain_last[b*BUF_DEPTH+:BUF_DEPTH]  <= drain_pick[b*BUF_DEPTH+:BUF_DEPTH];
          drain_addr[b*AW+:AW]                <= drain_pick_addr[b*AW+:AW];
        end else if (!kept[b]) begin
          drain_valid[b]                      <= 1'b0;
          drain_entry[b*BUF_DEPTH+:BUF_DEPTH] <= {BUF_DEPTH{1'b0}};
        end
      end
      count   <= outcome_count[outcome*COUNT_W+:COUNT_W];
      stall_q <= outcome_stall[outcome];
    end
  end

  // entry payload
  always @(posedge clk) begin
    for (i = 0; i < BUF_DEPTH; i = i + 1) begin
      if (lowest_free[i]) begin
        entry_addr[i*AW+:AW]       <= wr_addr;
        entry_bank[i*BANKS+:BANKS] <= wr_bank_select;
      end
      if (load[i]) begin
        entry_word[i*WORD_W+:WORD_W] <= wr_word;
      end
    end
  end

  assign stall = stall_q;

endmodule
