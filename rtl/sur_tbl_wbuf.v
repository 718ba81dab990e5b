// Coalescing write buffer of sur_tbl
//
// Parked writes sit in flop entries with a CAM on the address, one entry per
// address. The read, the write and the scrub each look the buffer up every
// cycle, and a write that hits an entry rewrites it. Each bank has a one-hot
// drain register that holds the entry it offers, picked a cycle ahead in
// round-robin order, and the row and word are read from that entry. The stall
// request is registered from the occupancy that the next cycle will see.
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
  scrub_hit,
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
  output scrub_hit;

  // drain
  output [BANKS-1:0] drain_ready;
  input [BANKS-1:0] drain_grant;
  output [BANKS*(AW-BANK_W)-1:0] drain_row;
  output [BANKS*WORD_W-1:0] drain_word;

  output stall;

  localparam ROW_W = AW - BANK_W;
  localparam COUNT_W = $clog2(BUF_DEPTH + 1);
  localparam [COUNT_W-1:0] LEVEL = STALL_LEVEL[COUNT_W-1:0];
  localparam [BUF_DEPTH-1:0] ONE = 1;

  // entries
  reg     [       BUF_DEPTH-1:0] entry_valid;
  reg     [    BUF_DEPTH*AW-1:0] entry_addr;
  reg     [ BUF_DEPTH*BANKS-1:0] entry_bank;
  reg     [BUF_DEPTH*WORD_W-1:0] entry_word;
  reg     [ BANKS*BUF_DEPTH-1:0] drain_after;
  reg     [           BANKS-1:0] drain_valid;
  reg     [ BANKS*BUF_DEPTH-1:0] drain_entry;
  reg     [         COUNT_W-1:0] count;
  reg                            stall_q;

  // lookups
  reg     [       BUF_DEPTH-1:0] rd_match;
  reg     [       BUF_DEPTH-1:0] wr_match;
  reg     [       BUF_DEPTH-1:0] scrub_match;
  reg     [          WORD_W-1:0] rd_select;
  wire                           wr_coalesce;
  wire    [       BUF_DEPTH-1:0] rewritten;

  // drain
  reg     [       BUF_DEPTH-1:0] candidate;
  reg     [       BUF_DEPTH-1:0] upper;
  reg     [       BUF_DEPTH-1:0] pick;
  reg     [ BANKS*BUF_DEPTH-1:0] drain_pick;
  reg     [           BANKS-1:0] picked;
  reg     [           BANKS-1:0] drain_rewritten;
  reg     [           BANKS-1:0] taken;
  reg     [           BANKS-1:0] kept;
  reg     [     BANKS*ROW_W-1:0] drain_row_select;
  reg     [    BANKS*WORD_W-1:0] drain_word_select;
  reg     [       BUF_DEPTH-1:0] drained;
  reg     [           BANKS-1:0] released;
  reg     [                 2:0] release_count;

  // allocation
  wire    [       BUF_DEPTH-1:0] free_entries;
  wire    [       BUF_DEPTH-1:0] alloc;
  wire    [       BUF_DEPTH-1:0] load;
  reg     [           BANKS-1:0] wr_bank_select;
  wire    [         COUNT_W-1:0] count_next;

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

  // address compare
  always @* begin
    for (i = 0; i < BUF_DEPTH; i = i + 1) begin
      rd_match[i]    = rd_lookup & entry_valid[i] & (entry_addr[i*AW+:AW] == rd_addr);
      wr_match[i]    = wr_lookup & entry_valid[i] & (entry_addr[i*AW+:AW] == wr_addr);
      scrub_match[i] = scrub_lookup & entry_valid[i] & (entry_addr[i*AW+:AW] == scrub_addr);
    end
  end

  assign rd_hit      = |rd_match;
  assign wr_hit      = |wr_match;
  assign scrub_hit   = |scrub_match;
  assign wr_coalesce = wr_lookup & wr_hit;
  assign rewritten   = {BUF_DEPTH{wr_coalesce}} & wr_match;

  // read merge word
  always @* begin
    rd_select = {WORD_W{1'b0}};
    for (i = 0; i < BUF_DEPTH; i = i + 1) begin
      rd_select = rd_select | ({WORD_W{rd_match[i]}} & entry_word[i*WORD_W+:WORD_W]);
    end
  end

  assign rd_word = rd_select;

  // Next drain per bank. The entry offered this cycle is left out of the
  // pick, so an entry that drains now is never offered again. The bank grant
  // arrives late and only chooses between the pick and the current offer at
  // the register: a refused offer stays, and a granted one gives way to the
  // pick. An entry that the write rewrote as it drained stays valid and can
  // be offered again.
  always @* begin
    drain_pick = {BANKS * BUF_DEPTH{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      for (i = 0; i < BUF_DEPTH; i = i + 1) begin
        candidate[i] = entry_valid[i] & entry_bank[i*BANKS+b] & ~drain_entry[b*BUF_DEPTH+i];
      end
      upper = candidate & drain_after[b*BUF_DEPTH+:BUF_DEPTH];
      if (|upper) begin
        pick = lowest(upper);
      end else begin
        pick = lowest(candidate);
      end
      drain_pick[b*BUF_DEPTH+:BUF_DEPTH] = pick;
      picked[b]                          = |candidate;
      drain_rewritten[b]                 = |(rewritten & drain_entry[b*BUF_DEPTH+:BUF_DEPTH]);
    end
  end

  // The offered row and word come from the entry itself, through the
  // registered one-hot drain_entry. A write that rewrites the entry loads the
  // entry, so the bank always takes its newest word. The late bank grant then
  // steers only the drain state and no register per word bit.
  always @* begin
    drain_row_select  = {BANKS * ROW_W{1'b0}};
    drain_word_select = {BANKS * WORD_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      for (i = 0; i < BUF_DEPTH; i = i + 1) begin
        drain_row_select[b*ROW_W +: ROW_W] = drain_row_select[b*ROW_W +: ROW_W]
                                           | ({ROW_W{drain_entry[b*BUF_DEPTH+i]}} & entry_addr[i*AW+BANK_W +: ROW_W]);
        drain_word_select[b*WORD_W +: WORD_W] = drain_word_select[b*WORD_W +: WORD_W]
                                              | ({WORD_W{drain_entry[b*BUF_DEPTH+i]}} & entry_word[i*WORD_W +: WORD_W]);
      end
    end
  end

  assign drain_ready = drain_valid;
  assign drain_row   = drain_row_select;
  assign drain_word  = drain_word_select;

  // Drained entries are released, except one that the write of the same cycle
  // rewrites. That entry stays valid with the new word, so the bank takes the
  // old word now and the new one on a later drain.
  always @* begin
    drained       = {BUF_DEPTH{1'b0}};
    release_count = 3'd0;
    for (b = 0; b < BANKS; b = b + 1) begin
      drained       = drained | ({BUF_DEPTH{drain_grant[b]}} & drain_entry[b*BUF_DEPTH+:BUF_DEPTH]);
      released[b]   = drain_grant[b] & ~drain_rewritten[b];
      taken[b]      = picked[b] & (~drain_valid[b] | drain_grant[b]);
      kept[b]       = drain_valid[b] & ~taken[b] & ~released[b];
      release_count = release_count + {2'b00, released[b]};
    end
  end

  // allocation of the lowest free entry
  assign free_entries = ~entry_valid;
  assign alloc        = {BUF_DEPTH{wr_park}} & free_entries & (~free_entries + ONE);
  assign load         = alloc | rewritten;

  always @* begin
    for (b = 0; b < BANKS; b = b + 1) begin
      wr_bank_select[b] = (wr_bank == b[BANK_W-1:0]);
    end
  end

  // occupancy and stall
  assign count_next = count + {{(COUNT_W - 1) {1'b0}}, |alloc} - {{(COUNT_W - 3) {1'b0}}, release_count};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= {BUF_DEPTH{1'b0}};
      drain_after <= {BANKS * BUF_DEPTH{1'b0}};
      drain_valid <= {BANKS{1'b0}};
      drain_entry <= {BANKS * BUF_DEPTH{1'b0}};
      count       <= {COUNT_W{1'b0}};
      stall_q     <= 1'b0;
    end else begin
      entry_valid <= (entry_valid & ~(drained & ~rewritten)) | alloc;
      for (b = 0; b < BANKS; b = b + 1) begin
        if (taken[b]) begin
          drain_valid[b]                      <= 1'b1;
          drain_entry[b*BUF_DEPTH+:BUF_DEPTH] <= drain_pick[b*BUF_DEPTH+:BUF_DEPTH];
          drain_after[b*BUF_DEPTH+:BUF_DEPTH] <= below_any(drain_pick[b*BUF_DEPTH+:BUF_DEPTH]);
        end else if (!kept[b]) begin
          drain_valid[b]                      <= 1'b0;
          drain_entry[b*BUF_DEPTH+:BUF_DEPTH] <= {BUF_DEPTH{1'b0}};
        end
      end
      count   <= count_next;
      stall_q <= (count_next >= LEVEL);
    end
  end

  // entry payload
  always @(posedge clk) begin
    for (i = 0; i < BUF_DEPTH; i = i + 1) begin
      if (alloc[i]) begin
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
