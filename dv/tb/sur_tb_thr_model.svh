// Token buckets and repeated orders of the reference model

// One possible history of the refill counter, with the buckets it leads to. A THR_INTERVAL write
// takes effect in one cycle between its address and a little after its response, and that cycle
// sets N, so the model follows every choice until a verdict tells them apart.
class sur_thr_line;
  bit [31:0] refills;
  bit [63:0] next_refill;
  bit [31:0] interval;
  int        writes_done;
  bit [31:0] sess_deficit[16];
  bit [31:0] sess_mark[16];
  bit [31:0] acct_deficit[int];
  bit [31:0] acct_mark[int];
  // cycle of the deposit of R from which an account bucket with a deficit has been old
  longint    acct_old_since[int];

  function sur_thr_line copy();
    sur_thr_line line = new();
    line.refills        = refills;
    line.next_refill    = next_refill;
    line.interval       = interval;
    line.writes_done    = writes_done;
    line.sess_deficit   = sess_deficit;
    line.sess_mark      = sess_mark;
    line.acct_deficit   = acct_deficit;
    line.acct_mark      = acct_mark;
    line.acct_old_since = acct_old_since;
    return line;
  endfunction

  // Two lines behave alike from here on when they refill in the same cycles and every bucket has the
  // same D' now. Only differences of R count, so neither R itself nor the stored D and S need agree.
  function bit same(sur_thr_line other);
    if (next_refill != other.next_refill || interval != other.interval || writes_done != other.writes_done)
      return 1'b0;
    foreach (sess_deficit[s])
      if (deficit_now(sess_deficit[s], sess_mark[s]) !=
          other.deficit_now(other.sess_deficit[s], other.sess_mark[s]))
        return 1'b0;
    foreach (acct_deficit[a])
      if (acct_now(a) != other.acct_now(a))
        return 1'b0;
    foreach (other.acct_deficit[a])
      if (acct_now(a) != other.acct_now(a))
        return 1'b0;
    return 1'b1;
  endfunction

  // D' of a bucket at the counter value of this line. A mark 2^31 or more refills old reads full.
  function bit [31:0] deficit_now(bit [31:0] deficit, bit [31:0] mark);
    bit [31:0] age = refills - mark;
    if (age[31])
      return 32'd0;
    return deficit > age ? deficit - age : 32'd0;
  endfunction

  function bit is_old(bit [31:0] deficit, bit [31:0] mark);
    bit [31:0] age = refills - mark;
    return deficit != 0 && age >= 32'hC000_0000;
  endfunction

  function bit sess_token(int session, bit [31:0] depth);
    return deficit_now(sess_deficit[session], sess_mark[session]) < depth;
  endfunction

  function bit [31:0] acct_now(int account);
    if (!acct_deficit.exists(account))
      return '0;
    return deficit_now(acct_deficit[account], acct_mark[account]);
  endfunction

  function bit acct_token(int account, bit [31:0] depth);
    return acct_now(account) < depth;
  endfunction

  function void take_sess(int session);
    sess_deficit[session] = deficit_now(sess_deficit[session], sess_mark[session]) + 1;
    sess_mark[session]    = refills;
  endfunction

  function void take_acct(int account);
    acct_deficit[account] = acct_now(account) + 1;
    acct_mark[account]    = refills;
    acct_old_since.delete(account);
  endfunction

  // R written by the testbench in the given cycle. While R counts up by one at most, rewriting an
  // old bucket as full never changes what an operation sees, so the rewrites are only made here,
  // as the gate will have made them by now: a session bucket in the cycle it turned old, an account
  // bucket once the walk has had walk_cycles since the deposit that made it old. Returns the
  // account buckets whose rewrite the model cannot place.
  function int deposit(bit [31:0] value, longint cycle, longint walk_cycles);
    int unplaced = 0;
    foreach (sess_deficit[s])
      if (is_old(sess_deficit[s], sess_mark[s])) begin
        sess_deficit[s] = '0;
        sess_mark[s]    = refills;
      end
    foreach (acct_deficit[a])
      if (is_old(acct_deficit[a], acct_mark[a])) begin
        if (acct_old_since.exists(a) && cycle - acct_old_since[a] >= walk_cycles) begin
          acct_deficit[a] = '0;
          acct_mark[a]    = refills;
        end else begin
          unplaced++;
        end
      end

    refills = value;
    acct_old_since.delete();
    foreach (acct_deficit[a])
      if (is_old(acct_deficit[a], acct_mark[a]))
        acct_old_since[a] = cycle;
    return unplaced;
  endfunction

  // the clock edge at the end of a cycle, with the time_ns of the cycle before it
  function void edge_at(longint unsigned time_ns);
    bit [63:0] behind = time_ns - next_refill;
    if (interval != 0 && !behind[63]) begin
      refills++;
      next_refill += interval;
    end
  endfunction

  // a THR_INTERVAL write in this cycle sets N from the same time_ns and does not refill
  function void write_at(longint unsigned time_ns, bit [31:0] value);
    interval    = value;
    next_refill = time_ns + value;
    writes_done++;
  endfunction
endclass

class sur_thr_write;
  bit [31:0] value;
  longint    first;
  longint    last;
endclass

class sur_thr_model;
  localparam int MAX_LINES = 64;

  // time_ns of the cycles not yet folded into the lines, from cycle time_base on, and of the cycle
  // before time_base, which the refill of cycle time_base sees
  longint          time_base;
  longint unsigned times[$];
  longint unsigned time_before;
  sur_thr_write    writes[$];
  int              writes_seen;
  sur_thr_line     lines[$];

  // deposits of R not yet reached by the fold
  longint          deposit_cycle[$];
  bit [31:0]       deposit_value[$];
  longint          deposit_walk[$];

  // repeat fingerprints by account
  bit [15:0] print_symbol[int];
  bit [7:0]  print_side[int];
  bit [31:0] print_qty[int];
  bit [63:0] print_price[int];
  bit [63:0] print_time[int];

  // result of the last check
  bit [7:0] reason;
  bit       wrote;

  // totals for the summary
  int tokens_taken;
  int throttled;
  int repeats;
  int free_outcomes;
  int error_count;

  function new();
    reset();
  endfunction

  function void reset();
    sur_thr_line line = new();
    foreach (line.sess_deficit[s]) begin
      line.sess_deficit[s] = '0;
      line.sess_mark[s]    = '0;
    end
    line.refills     = '0;
    line.next_refill = '0;
    line.interval    = '0;
    line.writes_done = 0;
    lines.delete();
    lines.push_back(line);
    times.delete();
    time_base   = -1;
    time_before = 0;
    writes.delete();
    writes_seen = 0;
    deposit_cycle.delete();
    deposit_value.delete();
    deposit_walk.delete();
    print_symbol.delete();
    print_side.delete();
    print_qty.delete();
    print_price.delete();
    print_time.delete();
    reason = SUR_RSN_NONE;
    wrote  = 1'b0;
  endfunction

  function void thr_error(string text);
    error_count++;
    $error("throttle model: %s", text);
  endfunction

  // hooks from the scoreboard

  function void sample_cycle(longint cycle, longint unsigned time_ns);
    if (time_base < 0 || times.size() == 0)
      time_base = cycle - times.size();
    times.push_back(time_ns);
  endfunction

  // first and last cycle in which the write may set N
  function void interval_written(bit [31:0] value, longint aw_cycle, longint w_cycle, longint b_cycle);
    sur_thr_write write = new();
    write.value = value;
    write.first = aw_cycle > w_cycle ? aw_cycle : w_cycle;
    write.last  = b_cycle + 2;
    if (write.first < time_base)
      thr_error($sformatf("THR_INTERVAL write at %0d lies before cycle %0d, already folded", write.first,
                          time_base));
    writes.push_back(write);
  endfunction

  // The testbench wrote R between the edges that open and close the cycle. The gate's walk of
  // BUCKET visits every account within walk_cycles at rest.
  function void refills_deposited(longint cycle, bit [31:0] value, longint walk_cycles);
    if (time_base >= 0 && cycle < time_base)
      thr_error($sformatf("deposit of R at %0d lies before cycle %0d, already folded", cycle, time_base));
    deposit_cycle.push_back(cycle);
    deposit_value.push_back(value);
    deposit_walk.push_back(walk_cycles);
    take_deposits();
  endfunction

  function void take_deposits();
    while (deposit_cycle.size() > 0 && time_base >= 0 && deposit_cycle[0] <= time_base) begin
      longint    cycle = deposit_cycle.pop_front();
      bit [31:0] value = deposit_value.pop_front();
      longint    walk  = deposit_walk.pop_front();
      foreach (lines[i]) begin
        int unplaced = lines[i].deposit(value, cycle, walk);
        if (unplaced != 0)
          thr_error($sformatf("deposit of R at %0d: %0d old account buckets may not have been rewritten yet",
                              cycle, unplaced));
      end
    end
  endfunction

  // whether some refill history has R at this value at the start of the cycle
  function bit refills_agree(longint cycle, bit [31:0] value);
    advance_to(cycle);
    foreach (lines[i])
      if (lines[i].refills == value)
        return 1'b1;
    return 1'b0;
  endfunction

  // Folds every cycle before the launch cycle into the lines.
  function void advance_to(longint launch_cycle);
    take_deposits();
    while (time_base >= 0 && time_base < launch_cycle) begin
      sur_thr_line next_lines[$];
      longint unsigned time_ns;
      if (times.size() == 0) begin
        thr_error($sformatf("no time_ns recorded for cycle %0d", time_base));
        return;
      end
      time_ns = times.pop_front();
      foreach (lines[i]) begin
        sur_thr_line line = lines[i];
        int          index = line.writes_done - writes_seen;
        if (index < writes.size() && writes[index].first <= time_base) begin
          if (time_base < writes[index].last) begin
            sur_thr_line late = line.copy();
            late.edge_at(time_before);
            add_line(next_lines, late);
          end
          line.write_at(time_before, writes[index].value);
        end else begin
          line.edge_at(time_before);
        end
        add_line(next_lines, line);
      end
      lines = next_lines;
      time_before = time_ns;
      time_base++;
      take_deposits();
      // writes that every line has taken are dropped
      while (writes.size() > 0) begin
        bit all_done = 1'b1;
        foreach (lines[i])
          if (lines[i].writes_done == writes_seen)
            all_done = 1'b0;
        if (!all_done)
          break;
        void'(writes.pop_front());
        writes_seen++;
      end
    end
  endfunction

  function void add_line(ref sur_thr_line next_lines[$], input sur_thr_line line);
    foreach (next_lines[i])
      if (next_lines[i].same(line))
        return;
    if (next_lines.size() >= MAX_LINES) begin
      thr_error($sformatf("more than %0d refill histories", MAX_LINES));
      return;
    end
    next_lines.push_back(line);
  endfunction

  function bit repeated(int account, bit [511:0] desc, longint unsigned launch_ns, bit [63:0] window);
    if (window == 0 || !print_qty.exists(account))
      return 1'b0;
    return print_symbol[account] == desc[SUR_D_SYMBOL +: 16] && print_side[account] == desc[SUR_D_SIDE +: 8] &&
           print_qty[account] == desc[SUR_D_QTY +: 32] && print_price[account] == desc[SUR_D_PRICE +: 64] &&
           64'(launch_ns - print_time[account]) < window;
  endfunction

  // A new order or replace that no check below THROTTLE_SESS has failed. Sets reason (a
  // throttle, REPEAT or NONE) and wrote (the BUCKET word was written), and takes the tokens.
  function void check(bit [3:0] session, int account, bit [511:0] desc, longint launch_cycle,
                      longint unsigned launch_ns, bit [31:0] sess_depth, bit [31:0] acct_depth,
                      bit [63:0] window, int observed);
    bit [7:0]    outcome[$];
    sur_thr_line kept[$];
    bit          repeat_hit;
    bit          agree;

    advance_to(launch_cycle);
    repeat_hit = repeated(account, desc, launch_ns, window);
    foreach (lines[i]) begin
      if (sess_depth != 0 && !lines[i].sess_token(session, sess_depth))
        outcome.push_back(SUR_RSN_THROTTLE_SESS);
      else if (acct_depth != 0 && !lines[i].acct_token(account, acct_depth))
        outcome.push_back(SUR_RSN_THROTTLE_ACCT);
      else
        outcome.push_back(repeat_hit ? SUR_RSN_REPEAT : SUR_RSN_NONE);
    end

    agree = 1'b1;
    foreach (outcome[i])
      if (outcome[i] != outcome[0])
        agree = 1'b0;
    if (!agree) begin
      // the refill histories differ here, so the gate's verdict picks among them
      bit [7:0] picked[$];
      free_outcomes++;
      foreach (lines[i])
        if (outcome[i] == observed || (outcome[i] == SUR_RSN_NONE && observed != SUR_RSN_THROTTLE_SESS &&
                                       observed != SUR_RSN_THROTTLE_ACCT && observed != SUR_RSN_REPEAT)) begin
          kept.push_back(lines[i]);
          picked.push_back(outcome[i]);
        end
      if (kept.size() == 0) begin
        thr_error($sformatf("session %0d account %0d: the gate gives 0x%02h, the refill histories allow %p",
                            session, account, observed, outcome));
      end else begin
        lines   = kept;
        outcome = picked;
      end
    end

    reason = outcome[0];
    wrote  = 1'b0;
    foreach (lines[i]) begin
      if (sess_depth != 0 && reason != SUR_RSN_THROTTLE_SESS)
        lines[i].take_sess(session);
      if (acct_depth != 0 && reason != SUR_RSN_THROTTLE_SESS && reason != SUR_RSN_THROTTLE_ACCT)
        lines[i].take_acct(account);
    end
    if (sess_depth != 0 && reason != SUR_RSN_THROTTLE_SESS)
      tokens_taken++;
    if (acct_depth != 0 && reason != SUR_RSN_THROTTLE_SESS && reason != SUR_RSN_THROTTLE_ACCT) begin
      tokens_taken++;
      wrote = 1'b1;
    end
    if (reason == SUR_RSN_THROTTLE_SESS || reason == SUR_RSN_THROTTLE_ACCT)
      throttled++;
    if (reason == SUR_RSN_REPEAT)
      repeats++;
  endfunction

  // an accepted new order or replacement leaves its fingerprint
  function void accept(int account, bit [511:0] desc, longint unsigned launch_ns);
    print_symbol[account] = desc[SUR_D_SYMBOL +: 16];
    print_side[account]   = desc[SUR_D_SIDE +: 8];
    print_qty[account]    = desc[SUR_D_QTY +: 32];
    print_price[account]  = desc[SUR_D_PRICE +: 64];
    print_time[account]   = launch_ns;
  endfunction

  function void report();
    $display("throttles: %0d tokens taken, %0d orders throttled, %0d repeated, %0d outcomes picked by the gate, %0d refill histories",
             tokens_taken, throttled, repeats, free_outcomes, lines.size());
  endfunction
endclass
