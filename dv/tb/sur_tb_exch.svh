// Exchange side: answers what the gate forwards with drop-copy reports on the event port

// One order as the exchange knows it
class sur_exch_order;
  bit [31:0] token;
  bit [3:0]  session;
  bit [31:0] clordid_lo;
  bit        sell;
  bit [15:0] symbol;
  bit [63:0] price;
  bit [31:0] qty;
  bit [31:0] leaves;
  bit        acked;
  bit        closed;
  bit        replacement;
  // replacement: the original's token; original: the pending replacement's token
  bit [31:0] link;
  bit        replace_pending;
  longint    forwarded_cycle;
endclass

// A request forwarded by the gate and not yet answered
class sur_exch_request;
  bit [7:0]  kind;
  bit [31:0] token;
  bit [31:0] token2;
  longint    due;
endclass

class sur_exchange;
  virtual sur_tb_if vif;
  sur_cfg           cfg;
  sur_evt_driver    edrv;

  sur_exch_order    book[bit [31:0]];
  bit [31:0]        by_id[bit [35:0]];
  bit [31:0]        live[$];
  bit [31:0]        closed_tokens[$];
  sur_exch_request  requests[$];
  bit [255:0]       sent[$];
  bit [31:0]        next_exec;

  // automatic exchange
  bit     auto_on;
  int     min_gap;
  int     max_queued;
  int     delay_min;
  int     delay_max;
  int     ack_pct;
  int     fill_permille;
  int     full_fill_pct;
  int     unsol_pct;
  int     exch_reject_pct;
  int     cancel_reject_pct;
  int     replace_reject_pct;
  int     replace_short_pct;
  int     noise_pct;
  bit     noise_on;
  longint price_min;
  longint price_max;
  longint last_send;

  // full-rate pacing and the closing exchange
  bit     pace_on;
  bit     hold;
  int     pace_backlog;
  int     fill_new_pct;
  int     close_live;
  bit     exec_skip[int];
  bit [15:0] ref_symbols[$];
  longint    ref_prices[$];

  // backlog estimate from the ports, resynchronized by the verdict stamps
  longint evt_ops;
  longint est_launched;
  longint est_before[64];
  bit     launch_at[longint];
  bit     block_at[longint];
  bit [7:0] ord_first_msg;
  bit       ord_in_packet;
  int       evt_beats;
  bit       evt_error;
  longint   stamp_base;

  // figures
  int     reports;
  int     noise_beats;
  int     kinds_sent[16];

  function new(virtual sur_tb_if vif, sur_cfg cfg, sur_evt_driver edrv);
    this.vif  = vif;
    this.cfg  = cfg;
    this.edrv = edrv;
    next_exec          = 32'd1;
    auto_on            = 1'b0;
    min_gap            = 1;
    max_queued         = 1;
    delay_min          = 0;
    delay_max          = 200;
    ack_pct            = 80;
    fill_permille           = 30;
    full_fill_pct      = 20;
    unsol_pct          = 2;
    exch_reject_pct    = 5;
    cancel_reject_pct  = 15;
    replace_reject_pct = 15;
    replace_short_pct  = 20;
    noise_pct          = 10;
    noise_on           = 1'b0;
    price_min          = 90_000_000;
    price_max          = 110_000_000;
    last_send          = -100;
    reports            = 0;
    noise_beats        = 0;
    pace_on            = 1'b0;
    hold               = 1'b0;
    pace_backlog       = 6;
    fill_new_pct       = 0;
    close_live         = -1;
    evt_ops            = 0;
    est_launched       = 0;
    stamp_base         = 0;
    ord_in_packet      = 1'b0;
    evt_beats          = 0;
    evt_error          = 1'b0;
  endfunction

  // Everything the exchange knew is gone after a reset of the gate.
  function void clear();
    book.delete();
    by_id.delete();
    live.delete();
    closed_tokens.delete();
    requests.delete();
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1)
        continue;
      if (vif.m_egr_tvalid === 1'b1 && vif.m_egr_tready === 1'b1)
        egress_seen(vif.m_egr_tdata, vif.m_egr_tdest, longint'(vif.cycle));
      if (pace_on)
        track_backlog(longint'(vif.cycle));
      if (auto_on)
        auto_step();
    end
  endtask

  // egress as the exchange receives it

  function void egress_seen(bit [255:0] data, bit [3:0] dest, longint cycle);
    bit [7:0] kind;
    kind = data[SUR_G_MSG +: 8];
    case (kind)
      SUR_EGR_NEW, SUR_EGR_REPLACE: begin
        sur_exch_order order = new();
        order.token           = data[SUR_G_TOKEN +: 32];
        order.session         = dest;
        order.clordid_lo      = data[SUR_G_CLORDID_LO +: 32];
        order.sell            = data[SUR_G_SIDE +: 8] == SUR_SIDE_SELL || data[SUR_G_SIDE +: 8] == SUR_SIDE_SHORT;
        order.symbol          = data[SUR_G_SYMBOL +: 16];
        order.price           = data[SUR_G_PRICE +: 64];
        order.qty             = data[SUR_G_QTY +: 32];
        order.leaves          = order.qty;
        order.acked           = 1'b0;
        order.closed          = 1'b0;
        order.replacement     = kind == SUR_EGR_REPLACE;
        order.link            = kind == SUR_EGR_REPLACE ? data[SUR_G_ORIG_TOKEN +: 32] : '0;
        order.forwarded_cycle = cycle;
        book[order.token]     = order;
        by_id[{dest, order.clordid_lo}] = order.token;
        if (kind == SUR_EGR_NEW) begin
          live.push_back(order.token);
          add_request(SUR_EGR_NEW, order.token, '0);
        end else begin
          if (book.exists(order.link)) begin
            book[order.link].replace_pending = 1'b1;
            book[order.link].link            = order.token;
          end
          add_request(SUR_EGR_REPLACE, order.link, order.token);
        end
      end
      SUR_EGR_CANCEL, SUR_EGR_GATE_CANCEL:
        add_request(kind, data[SUR_G_TOKEN +: 32], '0);
      default: ;
    endcase
  endfunction

  function void add_request(bit [7:0] kind, bit [31:0] token, bit [31:0] token2);
    sur_exch_request request = new();
    request.kind   = kind;
    request.token  = token;
    request.token2 = token2;
    request.due    = longint'(vif.cycle) + $urandom_range(delay_max, delay_min);
    requests.push_back(request);
  endfunction

  // lookups for tests

  function bit knows(bit [31:0] token);
    return book.exists(token);
  endfunction

  function sur_exch_order order_of(bit [31:0] token);
    return book.exists(token) ? book[token] : null;
  endfunction

  // Token of a forwarded order by its session and client order ID, 0 when not seen yet
  function bit [31:0] token_by_id(bit [3:0] session, bit [63:0] clordid);
    return by_id.exists({session, clordid[31:0]}) ? by_id[{session, clordid[31:0]}] : '0;
  endfunction

  task wait_token(bit [3:0] session, bit [63:0] clordid, output bit [31:0] token, input int limit = 5000);
    int waited = 0;
    token = token_by_id(session, clordid);
    while (token == '0 && waited < limit) begin
      @(posedge vif.clk);
      waited++;
      token = token_by_id(session, clordid);
    end
  endtask

  function int live_count();
    return live.size();
  endfunction

  // beats

  // IDs that fold into a set of exec_skip are passed over, so that no event reads those filter sets
  function bit [31:0] fresh_exec();
    bit [31:0] id;
    while (exec_skip.size() > 0 && exec_skip.exists(sur_fold(next_exec, 32, 11)))
      next_exec++;
    id = next_exec;
    next_exec++;
    if (next_exec == 0)
      next_exec = 32'd1;
    return id;
  endfunction

  function bit [255:0] report(bit [7:0] kind, bit [31:0] token, bit [3:0] session, bit [31:0] word2,
                              bit [31:0] leaves, bit [31:0] exec_id);
    bit [255:0] data = '0;
    data[SUR_E_TYPE +: 8]        = kind;
    data[SUR_E_SESSION +: 8]     = {4'd0, session};
    data[SUR_E_TOKEN +: 32]      = token;
    data[SUR_E_CLORDID_LO +: 32] = word2;
    data[SUR_E_LEAVES +: 32]     = leaves;
    data[SUR_E_EXEC_ID +: 32]    = exec_id;
    return data;
  endfunction

  // A report on a known order with its own session and client order ID and a fresh execution ID
  function bit [255:0] order_report(bit [7:0] kind, sur_exch_order order, bit [31:0] leaves);
    return report(kind, order.token, order.session, order.clordid_lo, leaves, fresh_exec());
  endfunction

  task send(bit [255:0] data, bit last = 1'b1, bit error_bit = 1'b0);
    sur_evt_item item = new();
    item.data  = data;
    item.last  = last;
    item.error = error_bit;
    sent.push_back(data);
    if (sent.size() > 256)
      void'(sent.pop_front());
    if (data[7:0] < 16)
      kinds_sent[data[7:0]]++;
    reports++;
    last_send = longint'(vif.cycle);
    edrv.send(item);
  endtask

  // bookkeeping of the exchange's own view

  function void close(sur_exch_order order);
    order.closed = 1'b1;
    order.leaves = '0;
    foreach (live[i])
      if (live[i] == order.token) begin
        live.delete(i);
        break;
      end
    closed_tokens.push_back(order.token);
    if (closed_tokens.size() > 512)
      void'(closed_tokens.pop_front());
  endfunction

  function bit usable(bit [31:0] token, string what);
    if (!book.exists(token)) begin
      $error("[%0d] exchange: %s of token 0x%08h, which the gate never forwarded", vif.cycle, what, token);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // reports on one order, for directed tests

  task ack(bit [31:0] token);
    if (!usable(token, "ACK"))
      return;
    book[token].acked = 1'b1;
    send(order_report(SUR_EV_ACK, book[token], book[token].leaves));
  endtask

  // A fill of qty at price (0 picks one at random). A fill above the leaves is sent as asked.
  task fill(bit [31:0] token, int unsigned qty, longint price = 0);
    sur_exch_order order;
    bit [255:0]    data;
    bit [31:0]     leaves;
    if (!usable(token, "FILL"))
      return;
    order  = book[token];
    leaves = qty > order.leaves ? 32'd0 : order.leaves - qty;
    data   = order_report(SUR_EV_FILL, order, leaves);
    data[SUR_E_PRICE +: 64]    = price > 0 ? price : pick_price();
    data[SUR_E_FILL_QTY +: 32] = qty;
    order.acked  = 1'b1;
    order.leaves = leaves;
    if (leaves == 0)
      close(order);
    send(data);
  endtask

  task cancel_ack(bit [31:0] token);
    if (!usable(token, "CANCEL_ACK"))
      return;
    send(order_report(SUR_EV_CANCEL_ACK, book[token], 0));
    close(book[token]);
  endtask

  task cancel_reject(bit [31:0] token, bit gate);
    bit [255:0] data;
    if (!usable(token, "CANCEL_REJECT"))
      return;
    data = order_report(SUR_EV_CANCEL_REJ, book[token], book[token].leaves);
    data[SUR_E_SYMBOL] = gate;
    send(data);
  endtask

  task unsol_cancel(bit [31:0] token);
    if (!usable(token, "UNSOL_CANCEL"))
      return;
    send(order_report(SUR_EV_UNSOL_CANCEL, book[token], 0));
    close(book[token]);
  endtask

  task exch_reject(bit [31:0] token);
    if (!usable(token, "EXCH_REJECT"))
      return;
    send(order_report(SUR_EV_EXCH_REJECT, book[token], 0));
    close(book[token]);
  endtask

  // Ack of the replace of orig. leaves < 0 gives the replacement's quantity less what the
  // original had filled, and 0 closes the replacement.
  task replace_ack(bit [31:0] orig, int leaves = -1);
    sur_exch_order original;
    sur_exch_order replacement;
    bit [255:0]    data;
    if (!usable(orig, "REPLACE_ACK"))
      return;
    original = book[orig];
    if (!usable(original.link, "REPLACE_ACK replacement"))
      return;
    replacement = book[original.link];
    if (leaves < 0)
      leaves = replace_leaves(original, replacement);
    data = report(SUR_EV_REPLACE_ACK, orig, original.session, replacement.token, leaves, fresh_exec());
    data[SUR_E_NEW_ID_LO +: 32] = replacement.clordid_lo;
    original.replace_pending = 1'b0;
    if (!original.closed)
      close(original);
    replacement.acked  = 1'b1;
    replacement.leaves = leaves;
    live.push_back(replacement.token);
    if (leaves == 0)
      close(replacement);
    send(data);
  endtask

  function int replace_leaves(sur_exch_order original, sur_exch_order replacement);
    bit [31:0] filled = original.qty - original.leaves;
    return filled >= replacement.qty ? 0 : int'(replacement.qty - filled);
  endfunction

  // Reject of the replace whose replacement is repl. The original goes on working.
  task replace_reject(bit [31:0] repl);
    sur_exch_order replacement;
    bit [255:0]    data;
    if (!usable(repl, "REPLACE_REJECT"))
      return;
    replacement = book[repl];
    data = report(SUR_EV_REPLACE_REJ, repl, replacement.session, replacement.link, 0, fresh_exec());
    data[SUR_E_NEW_ID_LO +: 32] = replacement.clordid_lo;
    if (book.exists(replacement.link))
      book[replacement.link].replace_pending = 1'b0;
    replacement.closed = 1'b1;
    closed_tokens.push_back(repl);
    send(data);
  endtask

  task ref_price(bit [15:0] symbol, longint price);
    bit [255:0] data = '0;
    data[SUR_E_TYPE +: 8]    = SUR_EV_REF_PRICE;
    data[SUR_E_SYMBOL +: 16] = symbol;
    data[SUR_E_PRICE +: 64]  = price;
    send(data);
  endtask

  // automatic exchange

  function longint pick_price();
    return longint'($urandom_range(32'(price_max - price_min))) + price_min;
  endfunction

  function void start_auto(bit noise = 1'b0);
    auto_on  = 1'b1;
    noise_on = noise;
  endfunction

  // The backlog estimate starts from an empty event queue, so pacing starts while the gate is quiet.
  function void start_paced(bit noise = 1'b0);
    pace_on      = 1'b1;
    evt_ops      = 0;
    est_launched = 0;
    launch_at.delete();
    block_at.delete();
    start_auto(noise);
  endfunction

  function void stop_auto();
    auto_on = 1'b0;
    pace_on = 1'b0;
    hold    = 1'b0;
  endfunction

  // Waits until the automatic exchange has answered every request and the port took every beat
  task settle(int limit = 100000);
    int waited = 0;
    while ((requests.size() > 0 || edrv.queued > 0) && waited < limit) begin
      @(posedge vif.clk);
      waited++;
    end
    if (requests.size() > 0 || edrv.queued > 0)
      $error("[%0d] exchange: %0d requests unanswered and %0d beats not taken after %0d cycles", vif.cycle,
             requests.size(), edrv.queued, limit);
  endtask

  task auto_step();
    int pick;
    if (hold)
      return;
    if (pace_on) begin
      pace_step();
      return;
    end
    if (edrv.queued >= max_queued || longint'(vif.cycle) - last_send <= min_gap)
      return;
    if (noise_on && $urandom_range(99) < noise_pct) begin
      noise();
      return;
    end
    pick = due_request();
    if (pick >= 0) begin
      sur_exch_request request = requests[pick];
      requests.delete(pick);
      answer(request);
      return;
    end
    if (live.size() > 0 && $urandom_range(999) < fill_permille) begin
      sur_exch_order order = book[live[$urandom_range(live.size() - 1)]];
      if ($urandom_range(99) < unsol_pct)
        unsol_cancel(order.token);
      else
        fill(order.token, $urandom_range(99) < full_fill_pct ? order.leaves :
                          $urandom_range(order.leaves > 1 ? order.leaves - 1 : 1, 1));
    end
  endtask

  // Full rate: a beat on the port, and one more behind it, while fewer than pace_backlog event
  // operations wait, so that every free slot finds one and the backlog stays far below the mark. A report is sent
  // when one is due, and otherwise a fill, a reference price or noise.
  task pace_step();
    int pick;
    int sent_before;
    if (edrv.queued > 1 || pace_waiting() >= pace_backlog)
      return;
    if (noise_on && $urandom_range(99) < noise_pct) begin
      noise();
      return;
    end
    sent_before = reports;
    pick   = due_request();
    if (pick >= 0) begin
      sur_exch_request request = requests[pick];
      requests.delete(pick);
      answer(request);
      if (reports != sent_before)
        return;
    end
    if (live.size() > 0 && ((close_live >= 0 && live.size() > close_live) || $urandom_range(999) < fill_permille))
      close_one();
    else if (ref_symbols.size() > 0) begin
      int which = $urandom_range(ref_symbols.size() - 1);
      ref_price(ref_symbols[which], ref_prices[which]);
    end else if (noise_on)
      noise();
  endtask

  // Only the reports still due, so that settle() can see the end
  function void pace_drain();
    ref_symbols.delete();
    ref_prices.delete();
    noise_on      = 1'b0;
    fill_permille = 0;
    close_live    = -1;
  endfunction

  task close_one();
    sur_exch_order order = book[live[$urandom_range(live.size() - 1)]];
    if ($urandom_range(99) < unsol_pct)
      unsol_cancel(order.token);
    else
      fill(order.token, $urandom_range(99) < full_fill_pct ? order.leaves :
                        $urandom_range(order.leaves > 1 ? order.leaves - 1 : 1, 1));
  endtask

  function longint pace_waiting();
    return evt_ops - est_launched;
  endfunction

  // The launch rule replayed at the ports: a packet takes its c2, a cancel or replace blocks
  // events at c6, and otherwise the oldest waiting operation launches. The estimate is put right
  // by the event count of each verdict's stamp, which names its launch at c2.
  function void track_backlog(longint cycle);
    longint launch = cycle - (SUR_VERDICT_CYCLE - 2);
    bit     verdict;
    bit [15:0] events;

    est_before[cycle % 64] = est_launched;
    if (!launch_at.exists(cycle) && !block_at.exists(cycle) && evt_ops > est_launched)
      est_launched++;
    launch_at.delete(cycle);
    block_at.delete(cycle);

    if (vif.s_ord_tvalid === 1'b1 && vif.s_ord_tready === 1'b1) begin
      if (!ord_in_packet)
        ord_first_msg = vif.s_ord_tdata[7:0];
      ord_in_packet = 1'b1;
      if (vif.s_ord_tlast === 1'b1) begin
        launch_at[cycle + 2] = 1'b1;
        if (ord_first_msg == SUR_MSG_CANCEL || ord_first_msg == SUR_MSG_REPLACE)
          block_at[cycle + 6] = 1'b1;
        ord_in_packet = 1'b0;
      end
    end
    if (vif.s_evt_tvalid === 1'b1 && vif.s_evt_tready === 1'b1) begin
      evt_beats++;
      evt_error |= vif.s_evt_tuser[0];
      if (vif.s_evt_tlast === 1'b1) begin
        bit [7:0] kind = vif.s_evt_tdata[SUR_E_TYPE +: 8];
        evt_ops += (kind == SUR_EV_REPLACE_ACK || kind == SUR_EV_REPLACE_REJ) && evt_beats == 1 && !evt_error ? 2 : 1;
        evt_beats = 0;
        evt_error = 1'b0;
      end
    end

    verdict = 1'b0;
    if (vif.m_egr_tvalid === 1'b1 && vif.m_egr_tready === 1'b1 &&
        vif.m_egr_tdata[SUR_G_MSG +: 8] != SUR_EGR_GATE_CANCEL) begin
      verdict = 1'b1;
      events  = vif.m_egr_tuser[15:0];
    end
    if (vif.m_rej_tvalid === 1'b1 && vif.m_rej_tready === 1'b1 &&
        vif.m_rej_tdata[SUR_R_KIND +: 8] == SUR_RJ_REJECT) begin
      verdict = 1'b1;
      events  = vif.m_rej_tdata[SUR_R_STAMP +: 16];
    end
    if (verdict && launch > cycle - 64) begin
      longint expected = est_before[launch % 64];
      longint delta    = longint'($signed(events - expected[15:0]));
      if (delta != 0) begin
        est_launched += delta;
        for (longint c = launch + 1; c <= cycle; c++)
          est_before[c % 64] += delta;
      end
    end
  endfunction

  // The oldest request that is due; one on an order with an earlier request waits behind it.
  function int due_request();
    foreach (requests[i]) begin
      bit blocked = 1'b0;
      if (requests[i].due > longint'(vif.cycle))
        continue;
      for (int j = 0; j < i; j++)
        if (requests[j].token == requests[i].token || requests[j].token2 == requests[i].token)
          blocked = 1'b1;
      if (!blocked)
        return i;
    end
    return -1;
  endfunction

  // Answers on orders the exchange has closed are dropped, except in noise mode.
  task answer(sur_exch_request request);
    sur_exch_order order;
    if (!book.exists(request.token))
      return;
    order = book[request.token];
    case (request.kind)
      SUR_EGR_NEW: begin
        if (order.closed || order.acked)
          return;
        if ($urandom_range(99) < exch_reject_pct)
          exch_reject(order.token);
        else if ($urandom_range(99) < fill_new_pct)
          fill(order.token, order.leaves);
        else if ($urandom_range(99) < ack_pct)
          ack(order.token);
      end
      SUR_EGR_CANCEL, SUR_EGR_GATE_CANCEL: begin
        if (order.closed || order.replace_pending) begin
          if (noise_on && $urandom_range(99) < noise_pct)
            cancel_reject(order.token, request.kind == SUR_EGR_GATE_CANCEL);
          return;
        end
        if ($urandom_range(99) < cancel_reject_pct)
          cancel_reject(order.token, request.kind == SUR_EGR_GATE_CANCEL);
        else
          cancel_ack(order.token);
      end
      SUR_EGR_REPLACE: begin
        sur_exch_order replacement = book[request.token2];
        if (order.closed || $urandom_range(99) < replace_reject_pct) begin
          replace_reject(replacement.token);
        end else begin
          int leaves = replace_leaves(order, replacement);
          if (leaves > 0 && $urandom_range(99) < replace_short_pct)
            leaves = $urandom_range(leaves - 1);
          replace_ack(order.token, leaves);
        end
      end
      default: ;
    endcase
  endtask

  // noise: beats the gate must refuse with an alarm

  task noise();
    bit [255:0] data;
    int         choice;
    noise_beats++;
    choice = $urandom_range(10);
    // a generation no handle reaches in a test, so the token names no order the gate will create
    data   = report(SUR_EV_ACK, {17'h1FFFF, 15'($urandom_range(cfg.orders - 1))}, 4'($urandom),
                    $urandom, $urandom, fresh_exec());
    case (choice)
      0: send(data, 1'b1, 1'b1);
      1: begin
        send(data, 1'b0);
        send(data, 1'b1);
      end
      2: begin
        data[SUR_E_TYPE +: 8] = $urandom_range(1) ? 8'd0 : 8'($urandom_range(255, 10));
        send(data);
      end
      3: begin
        data[SUR_E_EXEC_ID +: 32] = '0;
        send(data);
      end
      4: begin
        data[SUR_E_TYPE +: 8]      = SUR_EV_FILL;
        data[SUR_E_FILL_QTY +: 32] = '0;
        data[SUR_E_PRICE +: 64]    = pick_price();
        send(data);
      end
      5: begin
        // a report sent again with its execution ID
        if (sent.size() > 0)
          data = sent[$urandom_range(sent.size() - 1)];
        send(data);
      end
      6: begin
        // a closed order's token
        if (closed_tokens.size() > 0) begin
          sur_exch_order order = book[closed_tokens[$urandom_range(closed_tokens.size() - 1)]];
          data = order_report(SUR_EV_CANCEL_ACK, order, 0);
        end
        send(data);
      end
      7: begin
        // a handle beyond the order table
        if (cfg.orders < 32768)
          data[SUR_E_TOKEN +: 15] = 15'($urandom_range(32767, cfg.orders));
        data[SUR_E_TYPE +: 8] = SUR_EV_UNSOL_CANCEL;
        send(data);
      end
      8, 9: begin
        // a live order under the wrong session or client order ID
        if (live.size() > 0) begin
          sur_exch_order order = book[live[$urandom_range(live.size() - 1)]];
          data = order_report(SUR_EV_CANCEL_REJ, order, order.leaves);
          if (choice == 8)
            data[SUR_E_SESSION +: 8] = {4'd0, order.session ^ 4'(1 + $urandom_range(14))};
          else
            data[SUR_E_CLORDID_LO +: 32] = order.clordid_lo ^ 32'(1 + $urandom_range(1000));
        end
        send(data);
      end
      default: begin
        data[SUR_E_TYPE +: 8] = SUR_EV_FILL;
        data[SUR_E_FILL_QTY +: 32] = 32'h8000_0000 | $urandom;
        data[SUR_E_PRICE +: 64]    = pick_price();
        send(data);
      end
    endcase
  endtask

  function void summary();
    $display("exchange: %0d beats sent, %0d of them noise; acks %0d, fills %0d, cancel acks %0d, replace acks %0d, replace rejects %0d, cancel rejects %0d, exchange rejects %0d, unsolicited cancels %0d",
             reports, noise_beats, kinds_sent[SUR_EV_ACK], kinds_sent[SUR_EV_FILL], kinds_sent[SUR_EV_CANCEL_ACK],
             kinds_sent[SUR_EV_REPLACE_ACK], kinds_sent[SUR_EV_REPLACE_REJ], kinds_sent[SUR_EV_CANCEL_REJ],
             kinds_sent[SUR_EV_EXCH_REJECT], kinds_sent[SUR_EV_UNSOL_CANCEL]);
  endfunction
endclass
