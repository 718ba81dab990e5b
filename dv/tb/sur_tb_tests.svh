// Top-level tests, chosen with +test=NAME

virtual class sur_test;
  sur_env env;

  function new(sur_env env);
    this.env = env;
  endfunction

  pure virtual task body();

  function void error(string text);
    env.error(text);
  endfunction

  // stimulus helpers: each undoes the sequence number when the packet cannot match it

  function sur_stim good(sur_order_fields fields, int expect_reason = -1, string note = "");
    sur_stim stim = env.sessions[fields.session].build(fields);
    stim.expect_reason = expect_reason;
    stim.note          = note;
    return stim;
  endfunction

  function void undo_seq(int session);
    env.sessions[session].next_seq--;
  endfunction

  function sur_stim truncated(sur_order_fields fields, string note = "truncated");
    sur_stim stim = good(fields, SUR_RSN_TRUNCATED, note);
    undo_seq(fields.session);
    void'(stim.beats.pop_back());
    stim.beats[0].last = 1'b1;
    return stim;
  endfunction

  function sur_stim too_long(sur_order_fields fields, int beats, string note = "too long");
    sur_stim stim = good(fields, SUR_RSN_TOO_LONG, note);
    undo_seq(fields.session);
    stim.beats[1].last = 1'b0;
    while (stim.beats.size() < beats) begin
      sur_ord_beat_t beat = stim.beats[stim.beats.size() % 2];
      beat.last = 1'b0;
      stim.beats.push_back(beat);
    end
    stim.beats[beats - 1].last = 1'b1;
    return stim;
  endfunction

  // kind 0: error bit on beat 1, 1: error bit on beat 2, 2: another session on beat 2
  function sur_stim tuser_bad(sur_order_fields fields, int kind, string note = "tuser error");
    sur_stim stim = good(fields, SUR_RSN_TUSER_ERROR, note);
    undo_seq(fields.session);
    case (kind)
      0: stim.beats[0].user[4] = 1'b1;
      1: stim.beats[1].user[4] = 1'b1;
      default: stim.beats[1].user[3:0] = fields.session + 4'd1;
    endcase
    return stim;
  endfunction

  function sur_stim flipped(sur_order_fields fields, int bit_index, string note = "bit flip");
    sur_stim stim = good(fields, SUR_RSN_CRC, note);
    undo_seq(fields.session);
    stim.beats[bit_index / 256].data[bit_index % 256] ^= 1'b1;
    return stim;
  endfunction

  function sur_stim wrong_seq(sur_order_fields fields, int delta, string note = "sequence gap");
    bit [511:0] packet;
    sur_stim    stim;
    stim = good(fields, SUR_RSN_SEQUENCE, note);
    undo_seq(fields.session);
    packet = {stim.beats[1].data, stim.beats[0].data};
    packet[SUR_D_SEQ +: 32] = packet[SUR_D_SEQ +: 32] + delta;
    packet = sur_fix_crc(packet);
    stim.beats[0].data = packet[255:0];
    stim.beats[1].data = packet[511:256];
    return stim;
  endfunction

  task put(sur_stim stim, int gap = 0);
    stim.gap = gap;
    env.send_stim(stim);
  endtask

  task expect_order(sur_order_fields fields, int reason, string note, int gap = 0);
    env.send(fields, reason, note, gap);
  endtask

  // standard tables: one symbol per tick code and a few accounts
  task load_basic();
    sur_limit_info limit = new();
    env.put_group(1, SUR_POLICY_REJECT_NEW);
    env.put_group(2, SUR_POLICY_REJECT_NEW);
    env.simple_account(1, 1, 1, limit);
    env.simple_account(2, 2, 1);
    env.simple_symbol(100, 0, 2, 150_000_000, 500);
  endtask

  task read_all_orders();
    sur_cmd cmd;
    env.wait_quiet();
    for (int handle = 0; handle < env.model.ord.size() && handle < env.cfg.orders; handle++)
      env.table_read(SUR_TID_ORDER, handle, cmd);
  endtask

  task read_position(int account, int symbol);
    sur_cmd cmd;
    env.table_read(SUR_TID_POSITION, account, cmd, symbol);
  endtask
endclass

// Every sanitizer reason, their priority and the sequence rules
class sur_test_sanitizer extends sur_test;
  int rotation;

  function new(sur_env env);
    super.new(env);
    rotation = 0;
  endfunction

  // a good order; the symbols rotate so that no side of a wash entry fills up
  function sur_order_fields valid(int session, int qty = 100);
    rotation++;
    return env.order(session, 42, 7 + rotation % 8, 1'b0, qty, 150_250_000);
  endfunction

  task body();
    sur_order_fields fields;
    sur_order_fields base;
    sur_stim         stim;
    bit [511:0]      example;
    bit [7:0]        bad_types[3] = '{8'd0, 8'd4, 8'd255};

    env.reset();
    env.wait_init();
    env.put_group(1, SUR_POLICY_REJECT_NEW);
    env.simple_account(42, 1, 1);
    for (int symbol = 7; symbol < 15; symbol++)
      env.simple_symbol(symbol, 2, 2, 150_250_000, 1000);

    // worked example of the specification
    env.sessions[3].next_id = 64'h1001;
    fields = env.order(3, 42, 7, 1'b0, 300, 150_250_000);
    example = fields.pack();
    example[SUR_D_SEQ +: 32] = 32'd1;
    example = sur_fix_crc(example);
    if (example[255:0] != 256'h00000000_00001001_00000000_08F4A210_0000012C_0007002A_00000001_22010101 ||
        example[511:256] != 256'h25485BDB_00000000_00000000_00000000_00000000_00000000_00000000_00000000)
      error($sformatf("the worked example packs as %h", example));
    expect_order(fields, SUR_RSN_NONE, "worked example");

    // framing
    base = env.order(0, 42, 7, 1'b0, 100, 150_250_000);
    put(truncated(base));
    put(truncated(env.order(1, 42, 7, 1'b0, 100, 150_250_000), "truncated, then a descriptor at once"));
    expect_order(valid(1, 200), SUR_RSN_NONE, "descriptor right after a truncated one");
    put(too_long(env.order(2, 42, 7), 3));
    put(too_long(env.order(2, 42, 7), 4));
    put(too_long(env.order(2, 42, 7), 5, "five beats"));
    expect_order(valid(2), SUR_RSN_NONE, "after too-long packets");
    put(truncated(env.order(4, 42, 7)), 3);
    put(truncated(env.order(4, 42, 7)));
    put(truncated(env.order(4, 42, 7)));

    // tuser
    put(tuser_bad(env.order(5, 42, 7), 0));
    put(tuser_bad(env.order(5, 42, 7), 1));
    put(tuser_bad(env.order(5, 42, 7), 2, "session changes on beat 2"));

    // CRC
    put(flipped(env.order(6, 42, 7), 80, "flip in the account"));
    put(flipped(env.order(6, 42, 7), 300, "flip in the original id"));
    put(flipped(env.order(6, 42, 7), 400, "flip in the reserved bytes"));
    put(flipped(env.order(6, 42, 7), 481, "flip in the CRC"));
    expect_order(valid(6), SUR_RSN_NONE, "after CRC rejects");

    // sequence numbers
    put(wrong_seq(env.order(8, 42, 7), 1, "sequence ahead by one"));
    put(wrong_seq(env.order(8, 42, 7), 1000, "sequence far ahead"));
    put(wrong_seq(env.order(8, 42, 7), -1, "sequence repeated"));
    expect_order(valid(8), SUR_RSN_NONE, "expected number unchanged by gaps");
    env.set_seq(9, 32'hFFFF_FFFF);
    expect_order(valid(9), SUR_RSN_NONE, "sequence 0xFFFFFFFF");
    expect_order(valid(9), SUR_RSN_NONE, "sequence wraps to 0");
    env.set_seq(10, 32'd77);
    expect_order(valid(10), SUR_RSN_NONE, "sequence set by software");

    // message type and side
    foreach (bad_types[i]) begin
      fields = env.order(11, 42, 7);
      fields.msg = bad_types[i];
      expect_order(fields, SUR_RSN_MSG_TYPE, $sformatf("message type %0d", bad_types[i]));
    end
    fields = env.order(11, 42, 7);
    fields.side = 0;
    expect_order(fields, SUR_RSN_SIDE, "new with side 0");
    fields = env.order(11, 42, 7);
    fields.msg  = SUR_MSG_CANCEL;
    fields.side = 4;
    expect_order(fields, SUR_RSN_SIDE, "cancel with side 4");
    fields = env.order(11, 42, 7);
    fields.msg  = SUR_MSG_REPLACE;
    fields.side = 4;
    expect_order(fields, SUR_RSN_SIDE, "replace with side 4");

    // fields of new and replace
    fields = env.order(12, 42, 7);
    fields.otype = 0;
    expect_order(fields, SUR_RSN_ORDER_TYPE, "order type 0");
    fields = env.order(12, 42, 7);
    fields.msg   = SUR_MSG_REPLACE;
    fields.otype = 3;
    expect_order(fields, SUR_RSN_ORDER_TYPE, "replace with order type 3");
    fields = env.order(12, 42, 7);
    fields.msg    = SUR_MSG_CANCEL;
    fields.otype  = 7;
    fields.qty    = 0;
    fields.lot    = 15;
    fields.tick   = 15;
    fields.price  = -5;
    fields.origid = 64'hDEAD;
    expect_order(fields, SUR_RSN_UNKNOWN_ORDER, "cancel skips the order field checks");
    fields = env.order(12, 42, 7, 1'b0, 0);
    expect_order(fields, SUR_RSN_QTY_ZERO, "quantity 0");
    fields = env.order(12, 42, 7, 1'b0, 32'h8000_0000);
    expect_order(fields, SUR_RSN_QTY_RANGE, "quantity 2^31");
    fields = env.order(12, 42, 7, 1'b0, 32'hFFFF_FFFF);
    expect_order(fields, SUR_RSN_QTY_RANGE, "quantity 2^32-1");
    fields = env.order(12, 42, 7, 1'b0, 100);
    fields.lot = 4;
    expect_order(fields, SUR_RSN_LOT, "lot code 4");
    fields = env.order(12, 42, 7, 1'b0, 100);
    fields.lot = 15;
    expect_order(fields, SUR_RSN_LOT, "lot code 15");
    for (int code = 1; code < 4; code++) begin
      fields = env.order(12, 42, 7, 1'b0, int'(sur_lot_size(code)) + int'(sur_lot_size(code - 1)));
      fields.lot = code;
      expect_order(fields, SUR_RSN_LOT, $sformatf("quantity off the lot of code %0d", code));
    end
    fields = env.order(12, 42, 7, 1'b0, 100, 150_250_000);
    fields.tick = 5;
    expect_order(fields, SUR_RSN_TICK, "tick code 5");
    for (int code = 1; code < 5; code++) begin
      fields = env.order(12, 42, 7, 1'b0, 100, 150_000_000 + longint'(sur_tick_size(code - 1)));
      fields.tick = code;
      expect_order(fields, SUR_RSN_TICK, $sformatf("price off the tick of code %0d", code));
    end
    fields = env.order(12, 42, 7, 1'b0, 100, 0, 1'b1);
    fields.tick = 9;
    expect_order(fields, SUR_RSN_TICK, "market order with tick code 9");
    fields = env.order(12, 42, 7, 1'b0, 100, 0);
    expect_order(fields, SUR_RSN_PRICE, "limit price 0");
    fields = env.order(12, 42, 7, 1'b0, 100, -150_250_000);
    expect_order(fields, SUR_RSN_PRICE, "negative limit price");
    fields = env.order(12, 42, 7, 1'b0, 100, 0, 1'b1);
    fields.price = 10_000;
    expect_order(fields, SUR_RSN_PRICE, "market order with a price");
    fields = env.order(12, 42, 7, 1'b0, 100, 0, 1'b1);
    expect_order(fields, SUR_RSN_NONE, "market order");

    // priority among sanitizer reasons
    stim = truncated(env.order(13, 42, 7), "truncated with tuser error");
    stim.beats[0].user[4] = 1'b1;
    put(stim);
    stim = too_long(env.order(13, 42, 7), 3, "too long with tuser error");
    stim.beats[0].user[4] = 1'b1;
    put(stim);
    stim = tuser_bad(env.order(13, 42, 7), 0, "tuser error with bad CRC");
    stim.beats[0].data[9] ^= 1'b1;
    put(stim);
    fields = env.order(13, 42, 7);
    fields.msg = 9;
    stim = wrong_seq(fields, 3, "sequence gap with bad message type");
    put(stim);
    fields = env.order(13, 42, 7);
    fields.msg = 9;
    stim = flipped(fields, 100, "bad CRC with bad message type");
    put(stim);
    fields = env.order(13, 42, 7);
    fields.msg  = 0;
    fields.side = 0;
    expect_order(fields, SUR_RSN_MSG_TYPE, "bad message type and side");
    fields = env.order(13, 42, 7);
    fields.side  = 9;
    fields.otype = 9;
    expect_order(fields, SUR_RSN_SIDE, "bad side and order type");
    fields = env.order(13, 42, 7, 1'b0, 0);
    fields.otype = 0;
    expect_order(fields, SUR_RSN_ORDER_TYPE, "bad order type and quantity 0");
    fields = env.order(13, 42, 7, 1'b0, 0);
    fields.lot = 7;
    expect_order(fields, SUR_RSN_QTY_ZERO, "quantity 0 and bad lot code");
    fields = env.order(13, 42, 7, 1'b0, 32'h8000_0001);
    fields.lot = 1;
    expect_order(fields, SUR_RSN_QTY_RANGE, "quantity 2^31+1 off the lot");
    fields = env.order(13, 42, 7, 1'b0, 150, 150_250_001);
    expect_order(fields, SUR_RSN_LOT, "off the lot and the tick");
    fields = env.order(13, 42, 7, 1'b0, 100, 0);
    fields.tick = 6;
    expect_order(fields, SUR_RSN_TICK, "bad tick code and price 0");
    expect_order(valid(13), SUR_RSN_NONE, "after the priority cases");

    // interleaved sessions at full rate
    for (int i = 0; i < 64; i++) begin
      int session = i % 16;
      case (i % 4)
        0: expect_order(valid(session), SUR_RSN_NONE, "interleaved");
        1: put(truncated(env.order(session, 42, 7), "interleaved truncated"));
        2: put(flipped(env.order(session, 42, 7), i * 7, "interleaved bit flip"));
        default: put(wrong_seq(env.order(session, 42, 7), 2, "interleaved sequence gap"));
      endcase
    end
    env.check_registers();
  endtask
endclass

// Every later reason that is built, with their priorities and the effects on the tables
class sur_test_reasons extends sur_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task body();
    sur_order_fields fields;
    sur_order_fields a;
    sur_order_fields b;
    sur_order_fields b2;
    sur_order_fields c;
    sur_limit_info   limit;
    sur_account_info acct;
    sur_symbol_info  symbol;
    sur_cmd          cmd;

    env.reset();
    env.wait_init();
    for (int g = 1; g < 40; g++)
      env.put_group(g, SUR_POLICY_REJECT_NEW);
    env.simple_account(1, 1, 1);
    env.simple_account(2, 2, 1);
    env.simple_symbol(100, 0, 2, 150_000_000, 500);
    symbol = new();
    symbol.id        = 101;
    symbol.ref_valid = 1'b0;
    env.put_symbol(symbol);
    symbol = new();
    symbol.id    = 102;
    symbol.valid = 1'b0;
    env.put_symbol(symbol);
    env.simple_symbol(103, 1, 1, 100_000_000, 1000);

    // accounts and kill switches
    expect_order(env.order(0, 16'hFFFF, 100, 1'b0, 100, 150_000_000), SUR_RSN_ACCOUNT_UNKNOWN, "account 0xFFFF");
    expect_order(env.order(0, env.cfg.accounts, 100, 1'b0, 100, 150_000_000), SUR_RSN_ACCOUNT_UNKNOWN,
                 "account ACCOUNTS");
    expect_order(env.order(0, 5, 100, 1'b0, 100, 150_000_000), SUR_RSN_ACCOUNT_UNKNOWN, "account never written");
    fields = env.order(0, 5, 100);
    fields.msg    = SUR_MSG_CANCEL;
    fields.origid = 64'h1234;
    expect_order(fields, SUR_RSN_ACCOUNT_UNKNOWN, "cancel on an unknown account");
    acct = new();
    acct.id    = 3;
    acct.group = 3;
    acct.limit = 1;
    acct.valid = 1'b0;
    acct.kill  = 1'b1;
    env.put_account(acct);
    expect_order(env.order(0, 3, 100, 1'b0, 100, 150_000_000), SUR_RSN_ACCOUNT_UNKNOWN, "record not valid");
    acct = new();
    acct.id    = 4;
    acct.group = 4;
    acct.limit = 1;
    acct.valid = 1'b1;
    acct.kill  = 1'b1;
    env.put_account(acct);
    expect_order(env.order(0, 4, 100, 1'b0, 100, 150_000_000), SUR_RSN_KILL_ACCOUNT, "account kill");

    a = env.order(0, 1, 100, 1'b0, 100, 150_000_000);
    expect_order(a, SUR_RSN_NONE, "order A");
    env.write_reg(SUR_REG_CTRL, 32'd1);
    expect_order(env.order(0, 1, 100, 1'b0, 100, 150_000_000), SUR_RSN_KILL_GLOBAL, "global kill");
    expect_order(env.replace_of(a, 200, 150_000_000), SUR_RSN_KILL_GLOBAL, "replace under global kill");
    expect_order(env.order(0, 4, 100, 1'b0, 100, 150_000_000), SUR_RSN_KILL_GLOBAL, "global before account kill");
    env.write_reg(SUR_REG_SESSION_KILL, 32'h0000_0011);
    expect_order(env.order(4, 1, 100, 1'b0, 100, 150_000_000), SUR_RSN_KILL_GLOBAL, "global before session kill");
    env.write_reg(SUR_REG_CTRL, 32'd0);
    expect_order(env.order(4, 1, 100, 1'b0, 100, 150_000_000), SUR_RSN_KILL_SESSION, "session 4 killed");
    expect_order(env.order(0, 1, 100, 1'b0, 100, 150_000_000), SUR_RSN_KILL_SESSION, "session 0 killed");
    expect_order(env.cancel_of(a), SUR_RSN_NONE, "cancel passes a session kill");
    expect_order(env.order(5, 1, 100, 1'b0, 100, 150_000_000), SUR_RSN_NONE, "session 5 not killed");
    fields = env.order(4, 4, 100, 1'b0, 100, 150_000_000);
    expect_order(fields, SUR_RSN_KILL_SESSION, "session before account kill");
    env.write_reg(SUR_REG_SESSION_KILL, 32'd0);

    // symbols
    expect_order(env.order(1, 1, 16'hFFFF, 1'b0, 100, 150_000_000), SUR_RSN_SYMBOL_UNKNOWN, "symbol 0xFFFF");
    expect_order(env.order(1, 1, env.cfg.symbols, 1'b0, 100, 150_000_000), SUR_RSN_SYMBOL_UNKNOWN, "symbol SYMBOLS");
    expect_order(env.order(1, 1, 102, 1'b0, 100, 150_000_000), SUR_RSN_SYMBOL_UNKNOWN, "symbol record not valid");
    expect_order(env.order(1, 1, 555, 1'b0, 100, 150_000_000), SUR_RSN_SYMBOL_UNKNOWN, "symbol never written");
    fields = env.order(1, 1, 100, 1'b0, 100, 150_000_000);
    fields.lot = 1;
    expect_order(fields, SUR_RSN_SYMBOL_RULE, "lot code differs");
    fields = env.order(1, 1, 100, 1'b0, 100, 150_000_000);
    fields.tick = 1;
    expect_order(fields, SUR_RSN_SYMBOL_RULE, "tick code differs");
    expect_order(env.order(1, 1, 101, 1'b0, 100, 150_000_000), SUR_RSN_REF_MISSING, "no reference price");
    fields = env.order(1, 1, 101, 1'b0, 100, 150_000_000);
    fields.lot = 1;
    expect_order(fields, SUR_RSN_SYMBOL_RULE, "rule before missing reference");

    // targets of cancels and replaces
    fields = env.order(2, 1, 100);
    fields.msg    = SUR_MSG_CANCEL;
    fields.origid = 64'h7777;
    expect_order(fields, SUR_RSN_UNKNOWN_ORDER, "cancel of an unknown id");
    fields = env.order(2, 1, 100, 1'b0, 100, 150_000_000);
    fields.msg    = SUR_MSG_REPLACE;
    fields.origid = 64'h7777;
    expect_order(fields, SUR_RSN_UNKNOWN_ORDER, "replace of an unknown id");
    b = env.order(2, 1, 100, 1'b0, 100, 150_000_000);
    expect_order(b, SUR_RSN_NONE, "order B");
    fields = env.cancel_of(b);
    fields.session = 3;
    expect_order(fields, SUR_RSN_UNKNOWN_ORDER, "cancel from another session");
    fields = env.cancel_of(b);
    fields.account = 2;
    expect_order(fields, SUR_RSN_ORDER_MISMATCH, "cancel with another account");
    fields = env.cancel_of(b);
    fields.side = SUR_SIDE_SELL;
    expect_order(fields, SUR_RSN_ORDER_MISMATCH, "cancel with another side");
    fields = env.cancel_of(b);
    fields.symbol = 103;
    expect_order(fields, SUR_RSN_ORDER_MISMATCH, "cancel with another symbol");
    fields = env.replace_of(b, 100, 0);
    fields.otype = SUR_ORD_MARKET;
    fields.price = 0;
    expect_order(fields, SUR_RSN_ORDER_MISMATCH, "replace with another order type");
    b2 = env.replace_of(b, 200, 150_010_000);
    expect_order(b2, SUR_RSN_NONE, "replace B");
    expect_order(env.replace_of(b, 300, 150_000_000), SUR_RSN_ORDER_CLOSING, "replace of a replaced order");
    expect_order(env.cancel_of(b), SUR_RSN_ORDER_CLOSING, "cancel of a replaced order");
    expect_order(env.cancel_of(b2), SUR_RSN_ORDER_CLOSING, "cancel of an unconfirmed replacement");
    expect_order(env.replace_of(b2, 300, 150_000_000), SUR_RSN_ORDER_CLOSING, "replace of an unconfirmed replacement");
    c = env.order(2, 1, 100, 1'b0, 100, 150_000_000);
    expect_order(c, SUR_RSN_NONE, "order C");
    expect_order(env.cancel_of(c), SUR_RSN_NONE, "cancel C");
    expect_order(env.cancel_of(c), SUR_RSN_ORDER_CLOSING, "cancel C twice");
    expect_order(env.replace_of(c, 100, 150_000_000), SUR_RSN_ORDER_CLOSING, "replace after cancel");

    // duplicate ids
    fields = env.order(2, 1, 100, 1'b0, 100, 150_000_000);
    fields.clordid = c.clordid;
    expect_order(fields, SUR_RSN_DUPLICATE_ID, "new with a live id");
    fields = env.order(3, 1, 100, 1'b0, 100, 150_000_000);
    fields.clordid = c.clordid;
    expect_order(fields, SUR_RSN_NONE, "the same id on another session");
    a = env.order(2, 1, 100, 1'b0, 100, 150_000_000);
    expect_order(a, SUR_RSN_NONE, "order D");
    fields = env.replace_of(a, 100, 150_000_000);
    fields.clordid = a.clordid;
    expect_order(fields, SUR_RSN_DUPLICATE_ID, "replace that reuses its own id");
    fields = env.replace_of(a, 100, 150_000_000);
    fields.clordid = b2.clordid;
    expect_order(fields, SUR_RSN_DUPLICATE_ID, "replace onto another live id");
    fields = env.order(2, 1, 100, 1'b0, 150, 150_000_000);
    fields.lot = 1;
    expect_order(fields, SUR_RSN_SYMBOL_RULE, "rejected id");
    fields = fields.copy();
    fields.lot = 0;
    expect_order(fields, SUR_RSN_NONE, "a rejected id is free");

    // group move
    env.simple_account(6, 6, 1);
    env.simple_account(7, 7, 1);
    a = env.order(6, 6, 100, 1'b0, 100, 150_000_000);
    expect_order(a, SUR_RSN_NONE, "account 6 working");
    env.wait_quiet();
    acct = new();
    acct.id    = 6;
    acct.group = 8;
    acct.limit = 1;
    acct.valid = 1'b1;
    env.put_account(acct);
    acct = new();
    acct.id    = 7;
    acct.group = 9;
    acct.limit = 1;
    acct.valid = 1'b1;
    env.put_account(acct);
    expect_order(env.order(6, 6, 100, 1'b0, 100, 150_000_000), SUR_RSN_GROUP_MOVE, "new after a group move");
    expect_order(env.replace_of(a, 100, 150_000_000), SUR_RSN_GROUP_MOVE, "replace after a group move");
    expect_order(env.cancel_of(a), SUR_RSN_NONE, "cancel after a group move");
    expect_order(env.order(6, 7, 100, 1'b0, 100, 150_000_000), SUR_RSN_NONE, "moved account without orders");

    // reference age
    env.write_reg(SUR_REG_STALE_NS_LO, 32'd3000);
    env.simple_symbol(104, 0, 2, 150_000_000, 500);
    env.wait_cycles(2000);
    expect_order(env.order(7, 1, 104, 1'b0, 100, 150_000_000), SUR_RSN_REF_STALE, "reference older than STALE_NS");
    env.wait_quiet();
    env.simple_symbol(104, 0, 2, 150_000_000, 500);
    expect_order(env.order(7, 1, 104, 1'b0, 100, 150_000_000), SUR_RSN_NONE, "fresh reference");
    env.write_reg(SUR_REG_STALE_NS_HI, 32'd1);
    env.wait_cycles(2000);
    expect_order(env.order(7, 1, 104, 1'b0, 100, 150_000_000), SUR_RSN_NONE, "STALE_NS above 2^32");
    env.write_reg(SUR_REG_STALE_NS_HI, 32'd0);
    env.write_reg(SUR_REG_STALE_NS_LO, 32'h3B9A_CA00);
    env.table_read(SUR_TID_SYMBOL, 104, cmd);

    // collar of the specification example, buys from group 10 and sells from group 11
    env.simple_account(10, 10, 1);
    env.simple_account(11, 11, 1);
    expect_order(env.order(8, 10, 100, 1'b0, 100, 157_500_000), SUR_RSN_NONE, "buy on the collar edge");
    expect_order(env.order(8, 10, 100, 1'b0, 100, 158_000_000), SUR_RSN_COLLAR, "buy above the collar");
    expect_order(env.order(8, 11, 100, 1'b1, 100, 142_500_000), SUR_RSN_NONE, "sell on the collar edge");
    expect_order(env.order(8, 11, 100, 1'b1, 100, 142_490_000), SUR_RSN_COLLAR, "sell below the collar");
    expect_order(env.order(8, 10, 100, 1'b0, 100, 0, 1'b1), SUR_RSN_NONE, "market buy is not collared");

    // quantity and notional
    limit = new();
    limit.max_qty      = 1000;
    limit.max_notional = 64'd15_000_000_000;
    env.simple_account(12, 12, 12, limit);
    expect_order(env.order(9, 12, 100, 1'b0, 100, 150_000_000), SUR_RSN_NONE, "notional at the maximum");
    expect_order(env.order(9, 12, 100, 1'b0, 100, 150_010_000), SUR_RSN_NOTIONAL_LIMIT, "notional above");
    expect_order(env.order(9, 12, 100, 1'b0, 1001, 150_000_000), SUR_RSN_QTY_LIMIT, "quantity above");
    expect_order(env.order(9, 12, 100, 1'b0, 2000, 150_000_000), SUR_RSN_QTY_LIMIT, "quantity limit before notional");
    limit = new();
    limit.max_notional = 64'd15_915_527_400;
    env.simple_account(13, 13, 13, limit);
    limit = new();
    limit.max_notional = 64'd15_915_527_399;
    env.simple_account(14, 14, 14, limit);
    expect_order(env.order(9, 13, 100, 1'b0, 100, 0, 1'b1), SUR_RSN_NONE, "market notional at the bound");
    expect_order(env.order(9, 14, 100, 1'b0, 100, 0, 1'b1), SUR_RSN_NOTIONAL_LIMIT, "market notional above");
    limit = new();
    limit.max_qty      = 32'h7FFF_FFFF;
    limit.max_notional = '1;
    limit.max_buy      = '1;
    limit.credit       = '1;
    limit.max_position = 64'h7FFF_FFFF_FFFF_FFFF;
    env.simple_account(15, 15, 15, limit);
    env.simple_symbol(105, 0, 0, 64'd1 << 34, 500);
    expect_order(env.order(9, 15, 105, 1'b0, 1 << 30, 64'd1 << 34), SUR_RSN_NOTIONAL_RANGE, "notional 2^64");
    expect_order(env.order(9, 15, 105, 1'b0, 1 << 29, 64'd1 << 34), SUR_RSN_NOTIONAL_RANGE, "notional 2^63");
    expect_order(env.order(9, 15, 105, 1'b0, (1 << 29) - 1, 64'd1 << 34), SUR_RSN_NONE, "notional 2^63 - 2^34");
    env.simple_symbol(106, 0, 0, 64'd1 << 62, 16'hFFFF);
    expect_order(env.order(9, 15, 106, 1'b0, 1, 0, 1'b1), SUR_RSN_NOTIONAL_RANGE, "market bound above 2^63");

    // working count and open notional
    limit = new();
    limit.max_working = 2;
    env.simple_account(16, 16, 16, limit);
    a = env.order(10, 16, 100, 1'b0, 100, 150_000_000);
    expect_order(a, SUR_RSN_NONE, "first working");
    expect_order(env.order(10, 16, 100, 1'b0, 100, 150_000_000), SUR_RSN_NONE, "second working");
    expect_order(env.order(10, 16, 100, 1'b0, 100, 150_000_000), SUR_RSN_WORKING_LIMIT, "third working");
    expect_order(env.replace_of(a, 100, 150_000_000), SUR_RSN_WORKING_LIMIT, "replacement counts as working");
    expect_order(env.cancel_of(a), SUR_RSN_NONE, "cancel at the working limit");
    limit = new();
    limit.max_buy  = 64'd30_000_000_000;
    limit.max_sell = 64'd30_000_000_000;
    limit.credit   = 64'd70_000_000_000;
    env.simple_account(17, 17, 17, limit);
    env.simple_account(18, 18, 17);
    expect_order(env.order(11, 17, 100, 1'b0, 100, 150_000_000), SUR_RSN_NONE, "open buy 15e9");
    expect_order(env.order(11, 17, 100, 1'b0, 100, 150_000_000), SUR_RSN_NONE, "open buy at the maximum");
    expect_order(env.order(11, 17, 100, 1'b0, 1, 150_000_000), SUR_RSN_OPEN_BUY, "open buy above");
    expect_order(env.order(11, 18, 100, 1'b1, 100, 150_000_000), SUR_RSN_NONE, "open sell 15e9");
    expect_order(env.order(11, 18, 100, 1'b1, 100, 150_000_000), SUR_RSN_NONE, "open sell at the maximum");
    expect_order(env.order(11, 18, 100, 1'b1, 1, 150_000_000), SUR_RSN_OPEN_SELL, "open sell above");
    limit = new();
    limit.credit = 64'd40_000_000_000;
    env.simple_account(19, 19, 19, limit);
    env.simple_account(20, 20, 19);
    expect_order(env.order(11, 19, 100, 1'b0, 100, 150_000_000), SUR_RSN_NONE, "credit 15e9");
    expect_order(env.order(11, 19, 103, 1'b1, 150, 100_000_000), SUR_RSN_NONE, "credit 30e9");
    expect_order(env.order(11, 19, 100, 1'b0, 66, 150_000_000), SUR_RSN_NONE, "credit 39.9e9");
    expect_order(env.order(11, 19, 100, 1'b0, 1, 150_000_000), SUR_RSN_CREDIT, "credit above");

    // position
    limit = new();
    limit.max_position = 64'd500;
    env.simple_account(21, 21, 21, limit);
    env.simple_account(22, 22, 21);
    expect_order(env.order(12, 21, 100, 1'b0, 300, 150_000_000), SUR_RSN_NONE, "position 300");
    expect_order(env.order(12, 21, 100, 1'b0, 300, 150_000_000), SUR_RSN_POSITION, "position 600");
    expect_order(env.order(12, 21, 100, 1'b0, 200, 150_000_000), SUR_RSN_NONE, "position 500");
    expect_order(env.order(12, 21, 103, 1'b0, 500, 100_000_000), SUR_RSN_NONE, "position of another symbol");
    expect_order(env.order(12, 22, 100, 1'b1, 500, 150_000_000), SUR_RSN_NONE, "sell position 500");
    expect_order(env.order(12, 22, 100, 1'b1, 1, 150_000_000), SUR_RSN_POSITION, "sell position 501");
    limit = new();
    limit.max_position = '1;
    env.simple_account(23, 23, 23, limit);
    expect_order(env.order(12, 23, 100, 1'b0, 1, 150_000_000), SUR_RSN_POSITION, "maximum position -1");

    // priority among the limit checks
    limit = new();
    limit.max_qty      = 10;
    limit.max_notional = 10;
    limit.max_working  = 0;
    limit.max_buy      = 0;
    limit.credit       = 0;
    limit.max_position = 0;
    env.simple_account(24, 24, 24, limit);
    expect_order(env.order(13, 24, 100, 1'b0, 100, 150_000_000), SUR_RSN_QTY_LIMIT, "every limit fails");
    expect_order(env.order(13, 24, 100, 1'b0, 10, 150_000_000), SUR_RSN_NOTIONAL_LIMIT, "all but quantity fail");
    expect_order(env.order(13, 24, 101, 1'b0, 10, 150_000_000), SUR_RSN_REF_MISSING, "missing reference first");

    // read back what the orders left
    env.wait_quiet();
    foreach (env.accounts[id]) begin
      env.table_read(SUR_TID_EXPOSURE, id, cmd);
      env.table_read(SUR_TID_ACCOUNT, id, cmd);
      read_position(id, 100);
      read_position(id, 103);
    end
    env.table_read(SUR_TID_LIMIT, 17, cmd);
    env.table_read(SUR_TID_GROUP, 1, cmd);
    env.table_read(SUR_TID_SYMBOL, 100, cmd);
    env.table_read(SUR_TID_LOCK, 1, cmd);
    read_all_orders();
    env.check_exposures();
    env.check_registers();
  endtask
endclass

// Random order flow with corrupted descriptors and table commands in between
class sur_traffic;
  sur_env    env;
  sur_test   owner;
  int        account_ids[$];
  int        symbol_ids[$];
  int        limit_ids[$];
  int        corrupt_pct;
  int        cancel_pct;
  int        replace_pct;
  int        market_pct;
  int        cross_pct;
  bit        control;
  int        control_gap;
  bit        running;
  int        pair_count[bit [25:0]];
  int        corrupt_seen[8];
  int        control_seen[12];
  int        short_pct;
  int        long_sale_pct;
  int        locates_sent;
  bit        locating;
  bit [31:0] located[$];
  bit        spare_replacements;
  int        hot_pct;
  int        hot_account;
  int        hot_symbol;

  function new(sur_env env, sur_test owner);
    this.env    = env;
    this.owner  = owner;
    corrupt_pct = 5;
    cancel_pct  = 10;
    replace_pct = 10;
    market_pct  = 8;
    cross_pct   = 5;
    short_pct   = 30;
    long_sale_pct = 12;
    locates_sent  = 0;
    control     = 1'b1;
    control_gap = 400;
    void'($value$plusargs("corrupt_pct=%d", corrupt_pct));
    void'($value$plusargs("cross_pct=%d", cross_pct));
    spare_replacements = $test$plusargs("spare_replacements");
    hot_pct     = 0;
    hot_account = -1;
    hot_symbol  = -1;
  endfunction

  function longint unsigned range(longint unsigned low, longint unsigned high);
    return low + ({$urandom, $urandom} % (high - low + 1));
  endfunction

  function sur_limit_info random_limit(int id);
    sur_limit_info limit = new();
    limit.id           = id;
    limit.max_qty      = $urandom_range(100) < 10 ? 32'd500 : 32'(range(5000, 100000));
    limit.max_notional = range(64'd100_000_000_000, 64'd2_000_000_000_000);
    limit.max_buy      = range(64'd2_000_000_000_000, 64'd40_000_000_000_000);
    limit.max_sell     = range(64'd2_000_000_000_000, 64'd40_000_000_000_000);
    limit.credit       = range(64'd5_000_000_000_000, 64'd80_000_000_000_000);
    limit.max_position = range(20000, 2_000_000);
    limit.max_working  = 16'(range(50, 3000));
    return limit;
  endfunction

  task setup(int accounts, int groups, int limits, int symbols);
    int ids[int];
    env.axil.max_delay = 0;
    // every wash policy and value 3, so that crossing orders send gate cancels too
    for (int g = 1; g <= groups; g++)
      env.put_group(g, g % 4);
    for (int l = 1; l <= limits; l++) begin
      env.put_limit(random_limit(l));
      limit_ids.push_back(l);
    end
    while (account_ids.size() < accounts) begin
      int id = $urandom_range(env.cfg.accounts - 1);
      sur_account_info info;
      if (ids.exists(id))
        continue;
      ids[id] = 1;
      info = new();
      info.id    = id;
      info.group = $urandom_range(groups, 1);
      info.limit = $urandom_range(limits, 1);
      info.valid = $urandom_range(99) >= 3;
      info.kill  = 1'b0;
      info.long_sale = $urandom_range(99) < long_sale_pct;
      env.put_account(info);
      account_ids.push_back(id);
    end
    ids.delete();
    while (symbol_ids.size() < symbols) begin
      int id = $urandom_range(env.cfg.symbols - 1);
      sur_symbol_info info;
      longint unsigned tick;
      if (ids.exists(id))
        continue;
      ids[id] = 1;
      info = new();
      info.id        = id;
      info.valid     = $urandom_range(99) >= 3;
      info.lot       = $urandom_range(2);
      info.tick      = $urandom_range(4);
      info.collar    = 16'($urandom_range(1500, 200));
      info.ref_valid = $urandom_range(99) >= 3;
      tick           = sur_tick_size(info.tick);
      info.ref_price = range(200, 5000) * tick * (1 + 100_000 / tick);
      info.sell_only = $urandom_range(1);
      env.put_symbol(info);
      symbol_ids.push_back(id);
    end

    // located shares on a few pairs, so that some short sales pass
    for (int i = 0; i < 48; i++)
      send_locate(1'b1);
    env.axil.max_delay = 3;

    // the hot account and symbol: the first that can take orders
    foreach (account_ids[i])
      if (hot_account < 0 && env.accounts[account_ids[i]].valid)
        hot_account = account_ids[i];
    foreach (symbol_ids[i])
      if (hot_symbol < 0 && env.symbols[symbol_ids[i]].valid && env.symbols[symbol_ids[i]].ref_valid)
        hot_symbol = symbol_ids[i];
  endtask

  function int group_of(int account);
    return env.accounts.exists(account) ? env.accounts[account].group : 0;
  endfunction

  function longint random_price(sur_symbol_info info);
    longint tick;
    longint span;
    longint price;
    tick  = longint'(sur_tick_size(info.tick));
    span  = (longint'(info.ref_price) * info.collar / 10000) / tick;
    span  = span + span / 5 + 1;
    price = longint'(info.ref_price) + tick * (longint'($urandom_range(2 * span)) - span);
    if (price <= 0)
      price = tick;
    return price;
  endfunction

  // A new order on a group and symbol with room on its side, or null
  function sur_order_fields random_new(int session);
    int              account;
    int              symbol;
    bit [25:0]       key;
    sur_symbol_info  info;
    sur_order_fields fields;
    int              tries;
    bit              sell;

    // hot orders go to one account and symbol whatever the wash side holds
    if (hot_pct > 0 && $urandom_range(99) < hot_pct && hot_account >= 0 && hot_symbol >= 0) begin
      info = env.symbols[hot_symbol];
      sell = $urandom_range(99) < cross_pct ? !info.sell_only : info.sell_only;
      fields = env.order(session, hot_account, hot_symbol, sell, int'(sur_lot_size(info.lot)) * $urandom_range(30, 1),
                         random_price(info), $urandom_range(99) < market_pct);
      return maybe_short(fields);
    end
    // half the short sales go to pairs that were given a locate
    if (located.size() > 0 && $urandom_range(99) < short_pct / 2) begin
      bit [31:0] pair = located[$urandom_range(located.size() - 1)];
      key = {12'(group_of(pair[31:16])), 14'(pair[15:0])};
      if (!pair_count.exists(key) || pair_count[key] < 15) begin
        pair_count[key] = pair_count.exists(key) ? pair_count[key] + 1 : 1;
        info   = env.symbols[pair[15:0]];
        fields = env.order(session, pair[31:16], pair[15:0], 1'b1, int'(sur_lot_size(info.lot)) * $urandom_range(30, 1),
                           random_price(info), $urandom_range(99) < market_pct);
        fields.side = SUR_SIDE_SHORT;
        return fields;
      end
    end
    account = $urandom_range(99) < 3 ? int'($urandom_range(16'hFFFF)) : account_ids[$urandom_range(account_ids.size() - 1)];
    for (tries = 0; tries < 8; tries++) begin
      symbol = symbol_ids[$urandom_range(symbol_ids.size() - 1)];
      key    = {12'(group_of(account)), 14'(symbol)};
      if (!pair_count.exists(key) || pair_count[key] < 15)
        break;
    end
    if (tries == 8)
      return null;
    pair_count[key] = pair_count.exists(key) ? pair_count[key] + 1 : 1;
    info = env.symbols[symbol];
    sell = info.sell_only;
    if ($urandom_range(99) < cross_pct)
      sell = !sell;
    fields = env.order(session, account, symbol, sell, int'(sur_lot_size(info.lot)) * $urandom_range(30, 1),
                       random_price(info), $urandom_range(99) < market_pct);
    void'(maybe_short(fields));
    if ($urandom_range(99) < 2)
      fields.symbol = $urandom_range(16'hFFFF);
    if ($urandom_range(99) < 2)
      fields.lot = fields.lot ^ 4'd1;
    if ($urandom_range(99) < 2 && env.sessions[session].sent.size() > 0)
      fields.clordid = recent(session).clordid;
    return fields;
  endfunction

  // Some sells go out as short sales
  function sur_order_fields maybe_short(sur_order_fields fields);
    if (fields.side == SUR_SIDE_SELL && $urandom_range(99) < short_pct)
      fields.side = SUR_SIDE_SHORT;
    return fields;
  endfunction

  // A pair that a LOCATE may touch. The long runs keep some position sets clear.
  virtual function bit locate_clear(int account, int symbol);
    return 1'b1;
  endfunction

  // LOCATE on a known pair, or at rest on the hot pair too. Mostly grants, sometimes a cut.
  task send_locate(bit grant = 1'b0);
    int              account;
    int              symbol;
    longint          delta;
    sur_cmd          cmd;
    for (int tries = 0; tries < 8; tries++) begin
      account = account_ids[$urandom_range(account_ids.size() - 1)];
      symbol  = symbol_ids[$urandom_range(symbol_ids.size() - 1)];
      if (hot_account >= 0 && $urandom_range(3) == 0) begin
        account = hot_account;
        symbol  = hot_symbol;
      end
      if (locate_clear(account, symbol))
        break;
      account = -1;
    end
    if (account < 0 || symbol < 0)
      return;
    delta = grant || $urandom_range(99) < 80 ? longint'($urandom_range(3000, 10)) : -longint'($urandom_range(400, 1));
    env.locate(account, symbol, delta, cmd);
    locates_sent++;
    if (delta > 0)
      located.push_back({16'(account), 16'(symbol)});
  endtask

  // LOCATE commands on their own, for the runs that send no other command under traffic
  task locate_loop(int gap);
    locating = 1'b1;
    while (locating) begin
      repeat ($urandom_range(gap, gap / 2)) @(posedge env.vif.clk);
      if (locating)
        send_locate();
    end
  endtask

  // A recent request of the session. +spare_replacements leaves replacements out as targets.
  function sur_order_fields recent(int session);
    int count = env.sessions[session].sent.size();
    int pick;
    for (int tries = 0; tries < 8; tries++) begin
      pick = count - 1 - int'($urandom_range(count < 200 ? count - 1 : 199));
      if (!spare_replacements || env.sessions[session].sent[pick].msg != SUR_MSG_REPLACE)
        break;
    end
    if (spare_replacements && env.sessions[session].sent[pick].msg == SUR_MSG_REPLACE)
      return env.sessions[session].sent[0];
    return env.sessions[session].sent[pick];
  endfunction

  function sur_order_fields random_cancel(int session);
    sur_order_fields fields;
    if (env.sessions[session].sent.size() == 0)
      return null;
    fields = env.cancel_of(recent(session));
    case ($urandom_range(39))
      0: fields.side = fields.side ^ 8'd3;
      1: fields.account = fields.account + 1;
      2: fields.origid = fields.origid + 1;
      default: ;
    endcase
    return fields;
  endfunction

  function sur_order_fields random_replace(int session);
    sur_order_fields target;
    sur_symbol_info  info;
    bit [25:0]       key;
    if (env.sessions[session].sent.size() == 0)
      return null;
    target = recent(session);
    if (!env.symbols.exists(target.symbol))
      return null;
    key = {12'(group_of(target.account)), 14'(target.symbol)};
    if (pair_count.exists(key) && pair_count[key] >= 15)
      return null;
    pair_count[key] = pair_count.exists(key) ? pair_count[key] + 1 : 1;
    info = env.symbols[target.symbol];
    return env.replace_of(target, int'(sur_lot_size(info.lot)) * $urandom_range(30, 1), random_price(info));
  endfunction

  // one faulty packet, or a truncated one followed by a good one
  task send_corrupt(int session);
    sur_order_fields fields;
    sur_stim         stim;
    int              kind;
    fields = random_new(session);
    if (fields == null)
      fields = env.order(session, account_ids[0], symbol_ids[0], 1'b0, 1, 1);
    kind = $urandom_range(7);
    corrupt_seen[kind]++;
    case (kind)
      0: begin
        stim = owner.flipped(fields, $urandom_range(511), "bit flips");
        repeat ($urandom_range(2)) begin
          int bit_index = $urandom_range(511);
          stim.beats[bit_index / 256].data[bit_index % 256] ^= 1'b1;
        end
        stim.expect_reason = -1;
      end
      1: stim = owner.truncated(fields);
      2: begin
        env.send_stim(owner.truncated(fields, "truncated before a good packet"));
        fields = random_new(session);
        if (fields == null)
          fields = random_cancel(session);
        if (fields == null)
          return;
        stim = owner.good(fields, -1, "right after a truncated packet");
      end
      3: stim = owner.too_long(fields, $urandom_range(5, 3));
      4: stim = owner.flipped(fields, 480 + $urandom_range(31), "bad CRC");
      5: begin
        illegal_field(fields);
        stim = owner.good(fields, -1, "illegal field");
      end
      6: stim = owner.tuser_bad(fields, $urandom_range(2));
      default: stim = owner.wrong_seq(fields, $urandom_range(1) ? int'($urandom_range(5, 1)) : -int'($urandom_range(3, 1)));
    endcase
    env.send_stim(stim);
  endtask

  function void illegal_field(sur_order_fields fields);
    case ($urandom_range(10))
      0: fields.msg = $urandom_range(1) ? 8'd0 : 8'($urandom_range(255, 4));
      1: fields.side = $urandom_range(1) ? 8'd0 : 8'($urandom_range(255, 4));
      2: fields.otype = $urandom_range(1) ? 8'd0 : 8'($urandom_range(255, 3));
      3: fields.qty = 0;
      4: fields.qty = fields.qty | 32'h8000_0000;
      5: fields.lot = 4'($urandom_range(15, 4));
      6: fields.qty = fields.qty + 1;
      7: fields.tick = 4'($urandom_range(15, 5));
      8: fields.price = fields.price + 1;
      9: fields.price = fields.otype == SUR_ORD_MARKET ? 64'd100 : -fields.price;
      default: begin
        fields.otype = SUR_ORD_LIMIT;
        fields.price = 0;
      end
    endcase
  endfunction

  task run(int count);
    running = 1'b1;
    if (control)
      fork
        control_loop();
      join_none
    for (int i = 0; i < count; i++) begin
      int              session = $urandom_range(15);
      int              roll    = $urandom_range(99);
      sur_order_fields fields;
      while (env.drv.queued > 32)
        @(posedge env.vif.clk);
      if (roll < corrupt_pct) begin
        send_corrupt(session);
        continue;
      end
      fields = null;
      if (roll < corrupt_pct + cancel_pct)
        fields = random_cancel(session);
      else if (roll < corrupt_pct + cancel_pct + replace_pct)
        fields = random_replace(session);
      if (fields == null)
        fields = random_new(session);
      if (fields == null)
        fields = random_cancel(session);
      if (fields != null)
        env.send(fields);
    end
    running = 1'b0;
  endtask

  // table commands while orders flow, placed by the stamps
  task control_loop();
    sur_cmd cmd;
    while (running) begin
      int op;
      repeat ($urandom_range(control_gap, control_gap / 4)) @(posedge env.vif.clk);
      if (!running)
        break;
      op = $urandom_range(11);
      control_seen[op]++;
      case (op)
        0, 1: env.put_limit(random_limit(limit_ids[$urandom_range(limit_ids.size() - 1)]));
        2: begin
          sur_account_info info = env.accounts[account_ids[$urandom_range(account_ids.size() - 1)]];
          info.kill = $urandom_range(3) == 0;
          env.put_account(info);
        end
        3: begin
          sur_symbol_info info = env.symbols[symbol_ids[$urandom_range(symbol_ids.size() - 1)]];
          longint unsigned tick = sur_tick_size(info.tick);
          info.ref_price = info.ref_price + tick * $urandom_range(20) - tick * 10;
          env.put_symbol(info);
        end
        4, 5: env.table_read(SUR_TID_EXPOSURE, account_ids[$urandom_range(account_ids.size() - 1)], cmd);
        6: env.table_read(SUR_TID_POSITION, account_ids[$urandom_range(account_ids.size() - 1)], cmd,
                          symbol_ids[$urandom_range(symbol_ids.size() - 1)]);
        7: env.table_read(SUR_TID_ORDER, $urandom_range(env.model.accepted > 0 ? env.model.accepted : 1), cmd);
        8: env.table_read(SUR_TID_LOCK, account_ids[$urandom_range(account_ids.size() - 1)], cmd);
        9: env.table_read(SUR_TID_SYMBOL, symbol_ids[$urandom_range(symbol_ids.size() - 1)], cmd);
        11: send_locate();
        default: begin
          bit [25:0]     key;
          sur_wash_entry went;
          key = env.model.wash_key(group_of(account_ids[$urandom_range(account_ids.size() - 1)]),
                                   symbol_ids[$urandom_range(symbol_ids.size() - 1)]);
          if (env.model.wash.exists(key)) begin
            went = env.model.wash[key];
            env.table_read(SUR_TID_WASH, 16'(went.sub << 15 | went.set), cmd, 8'(went.way | $urandom_range(31) << 3));
          end else begin
            env.table_read(SUR_TID_WASH, 16'($urandom_range(1) << 15 | $urandom_range(4095)), cmd,
                           8'($urandom_range(255)));
          end
        end
      endcase
    end
  endtask

  function void report();
    $display("corrupted packets by kind (flip, truncated, truncated+good, too long, CRC, field, tuser, sequence): %0d %0d %0d %0d %0d %0d %0d %0d",
             corrupt_seen[0], corrupt_seen[1], corrupt_seen[2], corrupt_seen[3], corrupt_seen[4], corrupt_seen[5],
             corrupt_seen[6], corrupt_seen[7]);
    $display("table commands during traffic (limit, account, symbol, exposure, position, order, lock, symbol read, wash read, locate): %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
             control_seen[0] + control_seen[1], control_seen[2], control_seen[3], control_seen[4] + control_seen[5],
             control_seen[6], control_seen[7], control_seen[8], control_seen[9], control_seen[10], control_seen[11]);
    $display("LOCATE commands %0d in all, short sales forwarded %0d", locates_sent, env.model.shorts_accepted);
  endfunction
endclass

// Random flow: +orders=N, 5% corrupted, random backpressure unless +ready
class sur_test_random extends sur_test;
  int  orders;
  bit  always_ready;
  bit  require_no_stall;

  function new(sur_env env, int orders = 5000, bit always_ready = 1'b0, bit require_no_stall = 1'b0);
    super.new(env);
    this.orders           = orders;
    this.always_ready     = always_ready;
    this.require_no_stall = require_no_stall;
    void'($value$plusargs("orders=%d", this.orders));
    if ($test$plusargs("ready"))
      this.always_ready = 1'b1;
  endfunction

  task body();
    sur_traffic traffic = new(env, this);
    sur_cmd     cmd;
    longint     started;
    env.reset();
    env.wait_init();
    // the long run needs more group and symbol pairs, because no order ever closes
    if (orders > 20000)
      traffic.setup(64, 64, 16, 512);
    else
      traffic.setup(64, 16, 16, 128);
    if (!always_ready) begin
      env.egr_sink.mode = sur_sink::BURSTY;
      env.rej_sink.mode = sur_sink::BURSTY;
    end
    env.mon.offered = 0;
    env.mon.stalled = 0;
    started = longint'(env.vif.cycle);
    traffic.run(orders);
    env.wait_quiet(2000000);
    $display("%0d packets in %0d cycles", env.sb.packets_seen, longint'(env.vif.cycle) - started);
    env.report_throughput("ingress");
    if (require_no_stall && env.mon.stalled != 0)
      error($sformatf("ingress stalled in %0d cycles while both outputs were ready", env.mon.stalled));
    traffic.report();
    env.egr_sink.mode = sur_sink::ALWAYS;
    env.rej_sink.mode = sur_sink::ALWAYS;
    env.check_exposures();
    sur_book_check::compare(env, "random");
    for (int i = 0; i < 32; i++)
      read_position(traffic.account_ids[$urandom_range(traffic.account_ids.size() - 1)],
                    traffic.symbol_ids[$urandom_range(traffic.symbol_ids.size() - 1)]);
    for (int i = 0; i < 16; i++)
      env.table_read(SUR_TID_ORDER, $urandom_range(env.model.accepted), cmd);
    env.check_registers();
  endtask
endclass

// Back-to-back orders at one every two cycles: no stall and a fixed latency
class sur_test_throughput extends sur_test;
  int orders;
  int symbols;

  function new(sur_env env, int symbols);
    super.new(env);
    this.symbols = symbols;
    orders       = symbols == 1 ? 2000 : symbols * 15;
    void'($value$plusargs("orders=%d", orders));
  endfunction

  task body();
    longint first;
    longint span;
    int     forwarded;
    env.reset();
    env.wait_init();
    env.put_group(1, SUR_POLICY_REJECT_NEW);
    env.simple_account(1, 1, 1);
    env.axil.max_delay = 0;
    for (int s = 0; s < symbols; s++)
      env.simple_symbol(100 + s, 0, 0, 100_000_000, 1000);
    env.wait_quiet();
    env.mon.offered = 0;
    env.mon.stalled = 0;
    first = longint'(env.vif.cycle);
    for (int i = 0; i < orders; i++) begin
      while (env.drv.queued > 16)
        @(posedge env.vif.clk);
      env.send(env.order(i % 16, 1, 100 + i % symbols, 1'b0, 100, 100_000_000));
    end
    env.wait_quiet();
    span = env.mon.last_progress - first;
    $display("%0d orders on account 1 and %0d symbol(s); %0d cycles with a beat offered, %0d stalled",
             orders, symbols, env.mon.offered, env.mon.stalled);
    $display("ingress rate %0.3f beats per cycle over the offered cycles", env.mon.offered == 0 ? 0.0 :
             real'(env.mon.offered - env.mon.stalled) / real'(env.mon.offered));
    if (env.mon.stalled != 0)
      error($sformatf("ingress stalled in %0d cycles while both outputs were ready", env.mon.stalled));
    if (env.sb.latency_min != SUR_VERDICT_CYCLE || env.sb.latency_max != SUR_VERDICT_CYCLE)
      error($sformatf("verdict latency from %0d to %0d cycles", env.sb.latency_min, env.sb.latency_max));
    // every order is a buy of one group, so each symbol takes 16 and rejects the rest as WASH_SIDE_FULL
    forwarded = 0;
    for (int s = 0; s < symbols; s++)
      forwarded += (orders - s + symbols - 1) / symbols < 16 ? (orders - s + symbols - 1) / symbols : 16;
    if (env.sb.reason_seen[SUR_RSN_NONE] != forwarded ||
        env.sb.reason_seen[SUR_RSN_WASH_SIDE_FULL] != orders - forwarded)
      error($sformatf("%0d forwarded and %0d WASH_SIDE_FULL, expected %0d and %0d", env.sb.reason_seen[SUR_RSN_NONE],
                      env.sb.reason_seen[SUR_RSN_WASH_SIDE_FULL], forwarded, orders - forwarded));
    env.check_exposures();
    read_position(1, 100);
    env.check_registers();
  endtask
endclass

// Reduced sizes: full buckets, sets and handles, and keys that share a bucket or set
class sur_test_full extends sur_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  // index keys of one session whose two candidate buckets are those of the first one
  function void same_buckets(int session, bit [63:0] start, int count, ref bit [63:0] ids[$]);
    int sets[2];
    for (bit [63:0] id = start; ids.size() < count; id++) begin
      bit [67:0] key = env.model.index_key(session, id);
      if (ids.size() == 0) begin
        sets[0] = env.model.index_set(key, 0);
        sets[1] = env.model.index_set(key, 1);
        ids.push_back(id);
      end else if (env.model.index_set(key, 0) == sets[0] && env.model.index_set(key, 1) == sets[1]) begin
        ids.push_back(id);
      end
    end
  endfunction

  task body();
    bit [63:0]       ids[$];
    int              symbols_found[$];
    int              pos_sets[2];
    int              taken[2];
    sur_order_fields fields;
    sur_cmd          cmd;
    sur_limit_info   limit;

    // the examples of the specification at full size
    if (sur_hash({4'd5, 64'h0123_4567_89AB_CDEF}, 68, 13, 0) != 'h19E8 ||
        sur_hash({4'd5, 64'h0123_4567_89AB_CDEF}, 68, 13, 1) != 'h0C92)
      error("the index key of session 5 and ID 0x0123456789ABCDEF does not hash to sets 0x19E8 and 0x0C92");
    if (sur_hash({14'd7, 14'd42}, 28, 14, 0) != 'h36F6 || sur_hash({14'd7, 14'd42}, 28, 14, 1) != 'h2DE4)
      error("the position key of account 42 and symbol 7 does not hash to sets 0x36F6 and 0x2DE4");

    env.reset();
    env.wait_init();
    for (int g = 1; g <= 8; g++)
      env.put_group(g, SUR_POLICY_REJECT_NEW);
    limit = new();
    for (int a = 1; a <= 8; a++)
      env.simple_account(a, a, 1, limit);
    env.simple_symbol(100, 0, 0, 100_000_000, 1000);

    // eight keys in one pair of index buckets, back to back, then a ninth
    same_buckets(0, 64'h5000, 9, ids);
    $display("index keys 0x%0h to 0x%0h share buckets %0d and %0d", ids[0], ids[8],
             env.model.index_set(env.model.index_key(0, ids[0]), 0),
             env.model.index_set(env.model.index_key(0, ids[0]), 1));
    for (int i = 0; i < 9; i++) begin
      fields = env.order(0, 1, 100, 1'b0, 100, 100_000_000);
      fields.clordid = ids[i];
      expect_order(fields, i < 8 ? SUR_RSN_NONE : SUR_RSN_INDEX_FULL, $sformatf("index key %0d of one bucket pair", i));
    end
    env.wait_quiet();
    taken[0] = env.model.pos[env.model.pos_key(1, 100)].sub;
    taken[1] = env.model.pos[env.model.pos_key(1, 100)].set;

    // eight positions of account 2 in one pair of sets, then a ninth
    for (int symbol = 200; symbols_found.size() < 9 && symbol < env.cfg.symbols; symbol++) begin
      bit [27:0] key = env.model.pos_key(2, symbol);
      int s0 = env.model.pos_set(key, 0);
      int s1 = env.model.pos_set(key, 1);
      if ((taken[0] == 0 && s0 == taken[1]) || (taken[0] == 1 && s1 == taken[1]))
        continue;
      if (symbols_found.size() == 0) begin
        pos_sets[0] = s0;
        pos_sets[1] = s1;
        symbols_found.push_back(symbol);
      end else if (s0 == pos_sets[0] && s1 == pos_sets[1]) begin
        symbols_found.push_back(symbol);
      end
    end
    if (symbols_found.size() < 9) begin
      error("found no nine symbols with one pair of position sets");
      return;
    end
    foreach (symbols_found[i])
      env.simple_symbol(symbols_found[i], 0, 0, 100_000_000, 1000);
    foreach (symbols_found[i])
      expect_order(env.order(1, 2, symbols_found[i], 1'b0, 100, 100_000_000),
                   i < 8 ? SUR_RSN_NONE : SUR_RSN_POSITION_FULL, $sformatf("position %0d of one set pair", i));
    env.wait_quiet();
    foreach (symbols_found[i])
      read_position(2, symbols_found[i]);
    read_position(1, 100);

    // use up the handles, then one more
    for (int round = 0; round < 4 && env.model.free_list.size() > 0; round++) begin
      int room = env.model.free_list.size();
      for (int i = 0; i < room; i++) begin
        int account = 3 + (i % 6);
        fields = env.order(2, account, 100, 1'b0, 100, 100_000_000);
        expect_order(fields, -1, "filling the handles");
      end
      env.wait_quiet();
    end
    if (env.model.free_list.size() != 0)
      error("the handles could not be used up");
    do
      fields = env.order(3, 3, 100, 1'b0, 100, 100_000_000);
    while (env.model.index_ways_of(0, env.model.index_set(env.model.index_key(3, fields.clordid), 0)) == 4'hF &&
           env.model.index_ways_of(1, env.model.index_set(env.model.index_key(3, fields.clordid), 1)) == 4'hF);
    expect_order(fields, SUR_RSN_ORDERS_FULL, "no handle free");
    fields = env.order(3, 3, 100, 1'b0, 100, 100_000_000);
    fields.clordid = ids[0];
    fields.session = 0;
    expect_order(fields, SUR_RSN_DUPLICATE_ID, "duplicate while full");
    read_all_orders();

    // beyond the configured depths but within the full-size ones: launched, BAD_CMD
    env.table_read(SUR_TID_ORDER, env.cfg.orders, cmd);
    if (env.cfg.accounts < SUR_ACCOUNTS)
      env.table_read(SUR_TID_EXPOSURE, env.cfg.accounts, cmd);
    env.check_exposures();
    env.check_registers();
  endtask
endclass

// Review cases: forwarding distance, notional of 2^64, replace reservation
class sur_test_review extends sur_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  int fillers;

  // orders of another account, spread so that no wash side fills up
  task filler(int count);
    for (int i = 0; i < count; i++) begin
      expect_order(env.order(15, 2, 200 + fillers % 16, 1'b0, 100, 100_000_000), SUR_RSN_NONE, "filler");
      fillers++;
    end
  endtask

  task body();
    sur_order_fields a;
    sur_order_fields r;
    sur_order_fields fields;
    sur_limit_info   limit;
    sur_cmd          cmd;
    sur_cmd          exposure;

    env.reset();
    env.wait_init();
    for (int g = 1; g <= 4; g++)
      env.put_group(g, SUR_POLICY_REJECT_NEW);
    env.simple_account(1, 1, 1);
    env.simple_account(2, 2, 1);
    for (int s = 0; s < 8; s++)
      env.simple_symbol(100 + s, 0, 0, 100_000_000, 1000);
    for (int s = 0; s < 16; s++)
      env.simple_symbol(200 + s, 0, 0, 100_000_000, 1000);
    env.wait_quiet();

    // R1: the target n slots after its new order, for every distance up to 24
    for (int gap = 0; gap < 12; gap++) begin
      a = env.order(gap % 8, 1, 100 + gap % 8, 1'b0, 100, 100_000_000);
      expect_order(a, SUR_RSN_NONE, "new order");
      filler(gap);
      expect_order(env.cancel_of(a), SUR_RSN_NONE, $sformatf("cancel %0d slots after its new order", 2 * gap + 2));
      a = env.order(gap % 8, 1, 100 + gap % 8, 1'b0, 100, 100_000_000);
      expect_order(a, SUR_RSN_NONE, "new order");
      filler(gap);
      fields = env.order(gap % 8, 1, 100 + gap % 8, 1'b0, 100, 100_000_000);
      fields.clordid = a.clordid;
      expect_order(fields, SUR_RSN_DUPLICATE_ID, $sformatf("duplicate %0d slots after", 2 * gap + 2));
      a = env.order(gap % 8, 1, 100 + gap % 8, 1'b0, 100, 100_000_000);
      expect_order(a, SUR_RSN_NONE, "new order");
      filler(gap);
      r = env.replace_of(a, 200, 100_000_000);
      expect_order(r, SUR_RSN_NONE, $sformatf("replace %0d slots after", 2 * gap + 2));
      expect_order(env.cancel_of(r), SUR_RSN_ORDER_CLOSING, "cancel of the replacement right after");
      expect_order(env.cancel_of(a), SUR_RSN_ORDER_CLOSING, "cancel of the replaced original right after");
      env.wait_quiet();
    end

    // a notional of exactly 2^64
    limit = new();
    limit.max_qty = 32'h7FFF_FFFF;
    env.simple_account(3, 3, 3, limit);
    env.simple_symbol(120, 0, 0, 64'd1 << 34, 500);
    expect_order(env.order(0, 3, 120, 1'b0, 1 << 30, 64'd1 << 34), SUR_RSN_NOTIONAL_RANGE, "notional 2^64");

    // a replace reserves its full new quantity at its new price
    env.simple_account(4, 4, 1);
    env.simple_symbol(121, 0, 2, 10_000_000, 1000);
    a = env.order(1, 4, 121, 1'b0, 100, 10_000_000);
    expect_order(a, SUR_RSN_NONE, "buy 100 at 10.00");
    r = env.replace_of(a, 100, 10_050_000);
    expect_order(r, SUR_RSN_NONE, "replace with 100 at 10.05");
    env.wait_quiet();
    env.table_read(SUR_TID_EXPOSURE, 4, exposure);
    env.wait_quiet();
    if (exposure.read_obs[SUR_EXP_OPEN_BUY +: 64] != 64'd2_005_000_000)
      error($sformatf("open buy after the replace is %0d, expected 2,005,000,000",
                      exposure.read_obs[SUR_EXP_OPEN_BUY +: 64]));
    r = env.replace_of(r, 40, 10_020_000);
    expect_order(r, SUR_RSN_ORDER_CLOSING, "replace of an unconfirmed replacement");
    a = env.order(1, 4, 121, 1'b0, 300, 10_000_000);
    expect_order(a, SUR_RSN_NONE, "buy 300 at 10.00");
    r = env.replace_of(a, 50, 9_990_000);
    expect_order(r, SUR_RSN_NONE, "replace down to 50 at 9.99");
    env.wait_quiet();
    env.table_read(SUR_TID_EXPOSURE, 4, exposure);
    env.wait_quiet();
    if (exposure.read_obs[SUR_EXP_OPEN_BUY +: 64] != 64'd2_005_000_000 + 64'd3_000_000_000 + 64'd499_500_000)
      error($sformatf("open buy after the second replace is %0d", exposure.read_obs[SUR_EXP_OPEN_BUY +: 64]));
    read_position(4, 121);
    read_all_orders();
    env.check_exposures();
    env.check_registers();
  endtask
endclass

// A limit lowered below the exposure while orders stream at full rate, then raised
class sur_test_limit_inflight extends sur_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task body();
    sur_limit_info limit;
    int            orders;
    longint        lowered;
    orders = 960;
    env.reset();
    env.wait_init();
    env.put_group(1, SUR_POLICY_REJECT_NEW);
    limit = new();
    limit.max_buy = 64'd1_000_000_000_000_000;
    env.simple_account(1, 1, 1, limit);
    env.axil.max_delay = 0;
    for (int s = 0; s < 64; s++)
      env.simple_symbol(100 + s, 0, 0, 100_000_000, 1000);
    env.wait_quiet();
    env.axil.max_delay = 3;
    env.axil.check_busy_time = 1'b1;
    env.mon.offered = 0;
    env.mon.stalled = 0;
    fork
      begin
        for (int i = 0; i < orders; i++) begin
          while (env.drv.queued > 8)
            @(posedge env.vif.clk);
          env.send(env.order(i % 16, 1, 100 + i % 64, 1'b0, 100, 100_000_000));
        end
      end
      begin
        // each order reserves 1e10, so 300 orders hold 3e12
        while (env.sb.packets_seen < 300)
          @(posedge env.vif.clk);
        lowered       = longint'(env.vif.cycle);
        limit.max_buy = 64'd1_000_000_000_000;
        env.put_limit(limit);
        $display("[%0d] open buy limit lowered to 1e12 with %0d orders seen", env.vif.cycle, env.sb.packets_seen);
        while (env.sb.packets_seen < 600)
          @(posedge env.vif.clk);
        limit.max_buy     = 64'd1_000_000_000_000_000;
        limit.max_working = 450;
        env.put_limit(limit);
        $display("[%0d] open buy limit raised, working limit 450", env.vif.cycle);
        while (env.sb.packets_seen < 800)
          @(posedge env.vif.clk);
        limit.max_qty = 50;
        env.put_limit(limit);
        $display("[%0d] quantity limit lowered to 50", env.vif.cycle);
      end
    join
    env.wait_quiet();
    env.report_throughput("ingress with limit updates");
    if (env.mon.stalled != 0)
      error($sformatf("ingress stalled in %0d cycles while both outputs were ready", env.mon.stalled));
    if (env.sb.reason_seen[SUR_RSN_OPEN_BUY] == 0 || env.sb.reason_seen[SUR_RSN_WORKING_LIMIT] == 0 ||
        env.sb.reason_seen[SUR_RSN_QTY_LIMIT] == 0)
      error("the lowered limits rejected no order");
    $display("busy time of table commands under load: at most %0d cycles", env.sb.busy_max);
    env.check_exposures();
    env.check_registers();
  endtask
endclass

// Reset alone, in mid-traffic, and accesses waiting on every port when it ends
class sur_test_reset extends sur_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task check_reset_registers();
    bit [31:0] data;
    env.axil.check_reg(SUR_REG_ID, "ID");
    env.axil.check_reg(SUR_REG_VERSION, "VERSION");
    env.axil.check_reg(SUR_REG_CTRL, "CTRL");
    env.axil.check_reg(SUR_REG_SESSION_KILL, "SESSION_KILL");
    env.axil.check_reg(SUR_REG_IRQ_STATUS, "IRQ_STATUS");
    env.axil.check_reg(SUR_REG_IRQ_ENABLE, "IRQ_ENABLE");
    env.axil.check_reg(SUR_REG_STALE_NS_LO, "STALE_NS_LO");
    env.axil.check_reg(SUR_REG_STALE_NS_HI, "STALE_NS_HI");
    env.axil.check_reg(SUR_REG_REPEAT_NS_LO, "REPEAT_NS_LO");
    env.axil.check_reg(SUR_REG_REPEAT_NS_HI, "REPEAT_NS_HI");
    env.axil.check_reg(SUR_REG_THR_INTERVAL, "THR_INTERVAL");
    env.axil.check_reg(SUR_REG_THR_SESS, "THR_SESS");
    env.axil.check_reg(SUR_REG_THR_ACCT, "THR_ACCT");
    env.axil.check_reg(SUR_REG_ERR_INFO, "ERR_INFO");
    env.axil.check_reg(SUR_REG_ERR_ADDR, "ERR_ADDR");
    env.axil.check_reg(SUR_REG_ECC_SINGLES, "ECC_SINGLES");
    env.axil.check_reg(SUR_REG_ECC_DOUBLES, "ECC_DOUBLES");
    env.axil.check_reg(SUR_REG_NOTICE_DROPS, "NOTICE_DROPS");
    env.axil.check_reg(SUR_REG_STAMP, "STAMP");
    env.axil.check_reg(SUR_REG_TBL_CMD, "TBL_CMD");
    env.axil.check_reg(SUR_REG_TBL_ADDR, "TBL_ADDR");
    env.axil.check_reg(SUR_REG_TBL_STATUS, "TBL_STATUS");
    env.axil.check_reg(16'h001C, "unmapped 0x001C");
    env.axil.check_reg(16'h0800, "unmapped 0x0800");
    env.axil.check_reg(16'hFFFC, "unmapped 0xFFFC");
    for (int s = 0; s < 16; s++)
      env.axil.check_reg(SUR_REG_SEQ_EXPECT + 16'(4 * s), $sformatf("SEQ_EXPECT[%0d]", s));
    for (int w = 0; w < 16; w++) begin
      env.axil.read_ok(SUR_REG_TBL_DATA + 16'(4 * w), data);
      if (data != 0)
        error($sformatf("TBL_DATA[%0d] reads 0x%08h after reset", w, data));
    end
    for (int r = 0; r < 64; r++)
      env.axil.check_reg(SUR_REG_REASON_COUNT + 16'(4 * r), $sformatf("REASON_COUNT[0x%02h]", r));
  endtask

  task body();
    sur_order_fields fields;
    sur_cmd          cmd;
    bit [31:0]       id;
    bit [1:0]        resp;
    longint          release_cycle;
    longint          read_done;
    sur_account_info acct;

    // accesses waiting on every port while the reset is held
    env.reset_assert();
    env.axil.max_delay = 0;
    fork
      env.axil.read(SUR_REG_ID, id, resp);
      env.axil.write_ok(SUR_REG_SEQ_EXPECT + 16'd8, 32'd5);
    join_none
    env.sessions[2].next_seq = 5;
    fields = env.order(0, 1, 100, 1'b0, 100, 100_000_000);
    expect_order(fields, SUR_RSN_ACCOUNT_UNKNOWN, "packet waiting through the reset and the sweep");
    env.wait_cycles(6);
    env.reset_release();
    release_cycle = env.reset_release_cycle;
    wait fork;
    env.axil.max_delay = 3;
    read_done = longint'(env.vif.cycle);
    if (id != SUR_ID_VALUE || resp != 2'b00)
      error($sformatf("the read of ID waiting through the reset returned 0x%08h, response %0d", id, resp));
    // The internal reset ends two cycles after rst_n rises, and the port takes a transfer in the
    // next cycle, or one later where ready follows valid.
    $display("[%0d] the read address waiting through the reset was taken %0d cycles after rst_n rose",
             env.vif.cycle, env.axil.last_ar_cycle - release_cycle + 1);
    if (env.axil.last_ar_cycle > release_cycle + 3)
      error($sformatf("the read address waiting through the reset was taken %0d cycles after rst_n rose",
                      env.axil.last_ar_cycle - release_cycle + 1));

    // registers at their reset values while the sweep runs, and a table command issued in it
    check_reset_registers();
    env.axil.write(SUR_REG_CTRL, 32'h1, resp, 4'h1);
    if (resp != 2'b00)
      error($sformatf("a partial write of CTRL answered %0d", resp));
    env.axil.check_reg(SUR_REG_CTRL, "CTRL after a partial write");
    env.axil.write(SUR_REG_ID, 32'h0, resp);
    env.axil.check_reg(SUR_REG_ID, "ID after a write");
    env.axil.write(16'h0058, 32'hFFFF_FFFF, resp);
    if (resp != 2'b10)
      error($sformatf("a write to the unmapped offset 0x0058 answered %0d", resp));
    env.axil.check_reg(16'h0003, "ID at offset 3");
    env.axil.check_reg(16'h0086, "SEQ_EXPECT[1] at offset 0x86");
    acct = new();
    acct.id    = 2;
    acct.group = 1;
    acct.limit = 1;
    acct.valid = 1'b1;
    env.put_account(acct);
    env.wait_init();
    env.table_read(SUR_TID_ACCOUNT, 2, cmd);
    env.wait_quiet();

    // every table reads zero after the sweep
    env.table_read(SUR_TID_ACCOUNT, 1, cmd);
    env.table_read(SUR_TID_LIMIT, 1, cmd);
    env.table_read(SUR_TID_LIMIT, env.cfg.limits - 1, cmd);
    env.table_read(SUR_TID_GROUP, env.cfg.groups - 1, cmd);
    env.table_read(SUR_TID_SYMBOL, env.cfg.symbols - 1, cmd);
    env.table_read(SUR_TID_LOCK, env.cfg.accounts - 1, cmd);
    env.table_read(SUR_TID_EXPOSURE, 1, cmd);
    read_position(1, 100);
    env.table_read(SUR_TID_ORDER, 0, cmd);
    env.table_read(SUR_TID_ORDER, env.cfg.orders - 1, cmd);
    expect_order(env.order(2, 2, 100, 1'b0, 100, 100_000_000), SUR_RSN_SYMBOL_UNKNOWN,
                 "sequence number written through the reset");

    // a command written while one is busy, and refused commands
    env.axil.busy_check(SUR_TID_EXPOSURE, 16'd1);
    begin
      sur_cmd bad;
      env.axil.table_cmd(4'd13, 1'b0, 16'd0, '0, 0, 0, bad);
      env.axil.table_cmd(SUR_TID_EXPOSURE, 1'b1, 16'd0, '0, 0, 0, bad);
      env.axil.table_cmd(SUR_TID_ACCOUNT, 1'b0, 16'(env.cfg.accounts), '0, 0, 0, bad);
      env.axil.table_cmd(SUR_TID_ORDER, 1'b0, 16'(env.cfg.orders), '0, 0, 0, bad);
    end

    // reset in mid-traffic
    env.put_group(1, SUR_POLICY_REJECT_NEW);
    env.simple_account(1, 1, 1);
    for (int s = 0; s < 8; s++)
      env.simple_symbol(100 + s, 0, 0, 100_000_000, 1000);
    env.wait_quiet();
    for (int i = 0; i < 120; i++)
      env.send(env.order(i % 16, 1, 100 + i % 8, 1'b0, 100, 100_000_000));
    env.wait_cycles(150 + $urandom_range(40));
    env.reset(3);
    env.wait_init();
    expect_order(env.order(0, 1, 100, 1'b0, 100, 100_000_000), SUR_RSN_ACCOUNT_UNKNOWN, "tables lost in the reset");
    env.put_group(1, SUR_POLICY_REJECT_NEW);
    env.simple_account(1, 1, 1);
    for (int s = 0; s < 4; s++)
      env.simple_symbol(100 + s, 0, 0, 100_000_000, 1000);
    for (int i = 0; i < 32; i++)
      expect_order(env.order(i % 16, 1, 100 + i % 4, 1'b0, 100, 100_000_000), SUR_RSN_NONE, "after the reset");
    env.wait_quiet();
    env.table_read(SUR_TID_ORDER, 0, cmd);
    env.check_exposures();

    // a short reset pulse during the sweep, then a packet waiting for the end of the sweep
    env.reset(1);
    env.wait_cycles(100);
    env.reset_assert();
    expect_order(env.order(3, 1, 100, 1'b0, 100, 100_000_000), SUR_RSN_ACCOUNT_UNKNOWN,
                 "packet waiting for the end of the sweep");
    env.wait_cycles(2);
    env.reset_release();
    env.wait_init();
    env.wait_quiet();
    env.check_registers();
  endtask
endclass

// The event port accepts beats after the sweep: a garbage event and a reference price
class sur_test_event_port extends sur_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task body();
    bit [255:0]     data;
    sur_symbol_info symbol;
    int             waited;
    env.reset_assert();
    data = '0;
    data[SUR_E_TYPE +: 8] = 8'd0;
    env.send_event(data, 1'b1, 1'b1);
    env.wait_cycles(8);
    env.reset_release();
    env.wait_init();
    waited = 0;
    while (env.edrv.queued > 0 && waited < 2000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    if (env.edrv.queued > 0) begin
      error("the event port took no beat within 2,000 cycles of the end of the sweep");
      return;
    end
    env.put_group(1, SUR_POLICY_REJECT_NEW);
    env.simple_account(1, 1, 1);
    symbol = new();
    symbol.id        = 100;
    symbol.ref_valid = 1'b0;
    env.put_symbol(symbol);
    expect_order(env.order(0, 1, 100, 1'b0, 100, 100_000_000), SUR_RSN_REF_MISSING, "before the reference price");
    env.wait_quiet();
    data = '0;
    data[SUR_E_TYPE +: 8]    = SUR_EV_REF_PRICE;
    data[SUR_E_SYMBOL +: 16] = 100;
    data[SUR_E_PRICE +: 64]  = 100_000_000;
    env.send_event(data);
    data[SUR_E_PRICE +: 64] = 0;
    env.send_event(data);
    env.wait_cycles(50);
    expect_order(env.order(0, 1, 100, 1'b0, 100, 100_000_000), SUR_RSN_NONE, "after the reference price");
    env.wait_quiet();
    env.check_registers();
  endtask
endclass

// Memory errors through the RAM models: every single-bit error corrected, double-bit errors detected
class sur_test_ecc extends sur_test;
  int bit_step;

  function new(sur_env env);
    super.new(env);
    bit_step = 1;
    void'($value$plusargs("ecc_bit_step=%d", bit_step));
  endfunction

  // Flips bits of one word and tells the model. Returns 0 when the RAM paths are not known.
  task flip(bit [3:0] table_id, bit [15:0] address, int bit_a, int bit_b, output bit ok);
    int bits;
    env.wait_quiet();
    env.inject_mem(table_id, address, bit_a, bit_b, ok, bits);
    if (!ok)
      return;
    env.model.inject(table_id, address, bit_b < 0 ? 1 : 2);
  endtask

  task read_word(bit [3:0] table_id, bit [15:0] address, int account, int symbol);
    sur_cmd cmd;
    case (table_id)
      SUR_TID_POSITION: env.table_read(SUR_TID_POSITION, account, cmd, symbol);
      SUR_TID_LOCK:     env.table_read(SUR_TID_LOCK, account, cmd);
      default:          env.table_read(table_id, address, cmd);
    endcase
  endtask

  task body();
    sur_order_fields o1;
    sur_order_fields o2;
    sur_limit_info   limit;
    bit [3:0]        tables[8];
    bit [15:0]       words[8];
    bit [27:0]       pkey;
    bit [67:0]       ikey;
    bit              ok;
    int              bits;
    int              a;
    int              b;

    a = 100;
    b = 101;
    env.reset();
    env.wait_init();
    env.write_reg(SUR_REG_IRQ_ENABLE, 32'hF);
    env.put_group(3, SUR_POLICY_REJECT_NEW);
    env.put_group(4, SUR_POLICY_REJECT_NEW);
    limit = new();
    limit.id = 5;
    env.simple_account(a, 3, 5, limit);
    env.simple_account(b, 4, 5);
    env.simple_symbol(200, 0, 0, 100_000_000, 1000);
    o1 = env.order(0, a, 200, 1'b0, 100, 100_000_000);
    expect_order(o1, SUR_RSN_NONE, "order of account A");
    o2 = env.order(1, b, 200, 1'b0, 100, 100_000_000);
    expect_order(o2, SUR_RSN_NONE, "order of account B");
    env.wait_quiet();

    pkey = env.model.pos_key(a, 200);
    tables = '{SUR_TID_ACCOUNT, SUR_TID_LIMIT, SUR_TID_GROUP, SUR_TID_SYMBOL, SUR_TID_LOCK, SUR_TID_EXPOSURE,
               SUR_TID_POSITION, SUR_TID_ORDER};
    words  = '{16'(a), 16'd5, 16'd3, 16'd200, 16'(a >> 6), 16'(a),
               16'(env.model.pos[pkey].sub << 15 | env.model.pos[pkey].set), 16'd0};

    // every single-bit error of one word of each table, found by a table read
    foreach (tables[t]) begin
      env.mem_bits(tables[t], bits);
      if (bits == 0) begin
        error("sur_mem_paths.svh names no RAM instances, so no error can be injected");
        return;
      end
      for (int bit_index = 0; bit_index < bits; bit_index += bit_step) begin
        flip(tables[t], words[t], bit_index, -1, ok);
        read_word(tables[t], words[t], a, 200);
        flip(tables[t], words[t], bit_index, -1, ok);
      end
      for (int pair = 0; pair < 32 && 2 * pair + 1 < bits; pair++) begin
        flip(tables[t], words[t], 2 * pair, 2 * pair + 1, ok);
        read_word(tables[t], words[t], a, 200);
        flip(tables[t], words[t], 2 * pair, 2 * pair + 1, ok);
      end
      $display("[%0d] table %0d: %0d single-bit and %0d double-bit errors read back", env.vif.cycle, tables[t],
               (bits + bit_step - 1) / bit_step, bits / 2 < 32 ? bits / 2 : 32);
    end

    // single-bit errors in the index, found by cancels
    ikey = env.model.index_key(0, o1.clordid);
    begin
      sur_order_rec rec  = env.model.ord[env.model.index_map[ikey]];
      bit [15:0]    word = 16'(rec.index_sub << 15 | env.model.index_set(ikey, rec.index_sub));
      env.mem_bits(SUR_TID_INDEX, bits);
      for (int bit_index = 0; bit_index < bits; bit_index += 8 * bit_step) begin
        flip(SUR_TID_INDEX, word, bit_index, -1, ok);
        expect_order(env.cancel_of(o1), -1, "cancel over an index single-bit error");
        flip(SUR_TID_INDEX, word, bit_index, -1, ok);
      end
    end

    // double-bit errors found by orders: the order fails ECC and its account stays locked until cleared
    for (int t = 0; t < 4; t++) begin
      flip(tables[t], words[t], 4, 5, ok);
      expect_order(env.order(2, a, 200, 1'b0, 100, 100_000_000), SUR_RSN_ECC, $sformatf("double-bit error in table %0d", tables[t]));
      expect_order(env.order(2, a, 200, 1'b0, 100, 100_000_000), SUR_RSN_ECC, "the error stays");
      env.wait_quiet();
      case (tables[t])
        SUR_TID_ACCOUNT: env.put_account(env.accounts[a]);
        SUR_TID_LIMIT:   env.put_limit(env.limits[5]);
        SUR_TID_GROUP:   env.put_group(3, SUR_POLICY_REJECT_NEW);
        default:         env.put_symbol(env.symbols[200]);
      endcase
      expect_order(env.order(2, a, 200, 1'b0, 100, 100_000_000), SUR_RSN_ACCOUNT_LOCKED, "repaired, still locked");
      env.wait_quiet();
      env.clear_lock(a);
      expect_order(env.order(2, a, 200, 1'b0, 100, 100_000_000), SUR_RSN_NONE, "lock cleared");
    end

    // a lock word: every account of the word reads locked until each is cleared
    flip(SUR_TID_LOCK, 16'(a >> 6), 6, 7, ok);
    expect_order(env.order(3, a, 200, 1'b0, 100, 100_000_000), SUR_RSN_ECC, "double-bit error in the lock word");
    env.wait_quiet();
    read_word(SUR_TID_LOCK, 16'(a >> 6), b, 0);
    env.clear_lock(a);
    expect_order(env.order(3, a, 200, 1'b0, 100, 100_000_000), SUR_RSN_NONE, "account A cleared");
    expect_order(env.order(3, b, 200, 1'b0, 100, 100_000_000), SUR_RSN_ACCOUNT_LOCKED, "account B of the same word");
    env.wait_quiet();
    env.clear_lock(b);
    expect_order(env.order(3, b, 200, 1'b0, 100, 100_000_000), SUR_RSN_NONE, "account B cleared");

    // exposure, position and order record: the error stays until the word is written again
    flip(SUR_TID_EXPOSURE, 16'(a), 8, 9, ok);
    expect_order(env.order(4, a, 200, 1'b0, 100, 100_000_000), SUR_RSN_ECC, "double-bit error in the exposure");
    expect_order(env.order(4, b, 200, 1'b0, 100, 100_000_000), SUR_RSN_NONE, "another account");
    env.wait_quiet();
    env.clear_lock(a);
    expect_order(env.order(4, a, 200, 1'b0, 100, 100_000_000), SUR_RSN_ECC, "exposure still bad");
    env.wait_quiet();
    read_word(SUR_TID_EXPOSURE, 16'(a), a, 200);
    env.clear_lock(a);
    flip(SUR_TID_ORDER, 16'd1, 10, 11, ok);
    expect_order(env.cancel_of(o2), SUR_RSN_ECC, "double-bit error in the target record");
    env.wait_quiet();
    read_word(SUR_TID_ORDER, 16'd1, b, 200);
    env.clear_lock(b);

    // the wash store: errors in the key of way 0 of an entry's set, found by orders on that entry
    env.simple_symbol(202, 0, 0, 100_000_000, 1000);
    expect_order(env.order(5, b, 202, 1'b1, 100, 101_000_000), SUR_RSN_NONE, "entry of group 4 and symbol 202");
    env.wait_quiet();
    env.mem_bits(SUR_TID_WASH, bits);
    if (bits == 0) begin
      error("sur_mem_paths.svh names no RAM instance of the wash store");
    end else begin
      sur_wash_entry went = env.model.wash[env.model.wash_key(4, 202)];
      bit [15:0]     word = 16'(went.sub << 15 | went.set);
      for (int bit_index = 0; bit_index < bits; bit_index += (bits + 7) / 8) begin
        flip(SUR_TID_WASH, word, bit_index, -1, ok);
        expect_order(env.order(5, b, 202, 1'b0, 100, 99_000_000), SUR_RSN_NONE, "order over a wash single-bit error");
        env.wait_quiet();
        flip(SUR_TID_WASH, word, bit_index, -1, ok);
      end
      flip(SUR_TID_WASH, word, 2, 3, ok);
      expect_order(env.order(5, b, 202, 1'b0, 100, 99_000_000), SUR_RSN_ECC, "double-bit error in the wash store");
      env.wait_quiet();
      flip(SUR_TID_WASH, word, 2, 3, ok);
      env.clear_lock(b);
      expect_order(env.order(5, b, 202, 1'b0, 100, 99_000_000), SUR_RSN_NONE, "wash word restored, lock cleared");
    end

    // the account bucket: no table command reads it, so orders of account B find the errors. An
    // order that takes a token writes the word with fresh check bits, so we flip a bit back only
    // while the model still holds it.
    env.mem_bits(SUR_TID_BUCKET, bits);
    if (bits == 0) begin
      error("sur_mem_paths.svh names no RAM instance of the bucket table");
    end else begin
      for (int bit_index = 0; bit_index < bits; bit_index += (bits + 7) / 8) begin
        flip(SUR_TID_BUCKET, 16'(b), bit_index, -1, ok);
        expect_order(env.order(6, b, 200, 1'b0, 100, 100_000_000), SUR_RSN_NONE, "order over a bucket single-bit error");
        env.wait_quiet();
        if (env.model.fault_at(SUR_TID_BUCKET, 16'(b)) != 0)
          flip(SUR_TID_BUCKET, 16'(b), bit_index, -1, ok);
      end
      flip(SUR_TID_BUCKET, 16'(b), 2, 3, ok);
      expect_order(env.order(6, b, 200, 1'b0, 100, 100_000_000), SUR_RSN_ECC, "double-bit error in the bucket");
      expect_order(env.order(6, b, 200, 1'b0, 100, 100_000_000), SUR_RSN_ECC, "the bucket error stays");
      env.wait_quiet();
      if (env.model.fault_at(SUR_TID_BUCKET, 16'(b)) != 0)
        flip(SUR_TID_BUCKET, 16'(b), 2, 3, ok);
      env.clear_lock(b);
      expect_order(env.order(6, b, 200, 1'b0, 100, 100_000_000), SUR_RSN_NONE, "bucket restored, lock cleared");
    end
    env.check_registers();
  endtask
endclass

// Full size: random client order IDs, accounts and symbols fill every handle, none refused for a
// full index bucket, and one order more finds no handle
class sur_test_place_orders extends sur_test;
  int orders;
  int account_count;
  int group_count;
  int symbol_count;

  function new(sur_env env);
    super.new(env);
    orders        = env.cfg.orders;
    account_count = 2048;
    group_count   = 256;
    symbol_count  = 1024;
    void'($value$plusargs("accounts=%d", account_count));
    void'($value$plusargs("symbols=%d", symbol_count));
  endfunction

  // a fresh random ID of a random session, never sent before
  function sur_order_fields random_order(int account, int symbol, bit sell, ref bit used[bit [67:0]]);
    sur_order_fields fields;
    int              session;
    bit [63:0]       id;
    do begin
      session = $urandom_range(15);
      id      = {$urandom, $urandom};
    end while (used.exists(env.model.index_key(4'(session), id)));
    used[env.model.index_key(4'(session), id)] = 1'b1;
    fields = env.order(session, account, symbol, sell, 100, 100_000_000);
    fields.clordid = id;
    return fields;
  endfunction

  task body();
    int              account_ids[$];
    int              symbol_ids[$];
    int              picked[int];
    bit              used[bit [67:0]];
    bit              pair_sell[bit [25:0]];
    int              pair_count[bit [25:0]];
    int              account_group[int];
    int              session_count[16];
    int              placed_account[$];
    int              placed_symbol[$];
    int              index_sub[2];
    int              full_buckets;
    sur_order_fields fields;
    sur_limit_info   limit;
    sur_cmd          cmd;
    longint          started;
    sur_account_info account_infos[$];
    sur_symbol_info  symbol_infos[$];

    env.reset();
    env.wait_init();

    // tables: one open limit record, random accounts in a few groups, random symbols
    env.axil.max_delay = 0;
    for (int g = 1; g <= group_count; g++)
      env.put_group(g, SUR_POLICY_REJECT_NEW);
    limit = new();
    limit.id = 1;
    env.put_limit(limit);
    env.axil.poll_gap = 0;
    while (account_ids.size() < account_count) begin
      int              id = $urandom_range(env.cfg.accounts - 1);
      sur_account_info info;
      if (picked.exists(id))
        continue;
      picked[id] = 1;
      account_group[id] = $urandom_range(group_count, 1);
      info       = new();
      info.id    = id;
      info.group = account_group[id];
      info.limit = 1;
      info.valid = 1'b1;
      info.kill  = 1'b0;
      account_infos.push_back(info);
      account_ids.push_back(id);
    end
    env.put_accounts(account_infos);
    picked.delete();
    while (symbol_ids.size() < symbol_count) begin
      int             id = $urandom_range(env.cfg.symbols - 1);
      sur_symbol_info info;
      if (picked.exists(id))
        continue;
      picked[id] = 1;
      info           = new();
      info.id        = id;
      info.ref_price = 100_000_000;
      info.collar    = 1000;
      symbol_infos.push_back(info);
      symbol_ids.push_back(id);
    end
    env.put_symbols(symbol_infos);
    env.axil.poll_gap = 2;
    env.wait_quiet();
    env.axil.max_delay = 3;
    $display("[%0d] %0d accounts in %0d groups and %0d symbols written", env.vif.cycle, account_count, group_count,
             symbol_count);

    // Each group and symbol keeps the side of its first order and at most 15 orders, so no order
    // crosses and no wash side fills up.
    started = longint'(env.vif.cycle);
    for (int i = 0; i < orders; i++) begin
      int        account;
      int        symbol;
      bit [25:0] pair;
      do begin
        account = account_ids[$urandom_range(account_ids.size() - 1)];
        symbol  = symbol_ids[$urandom_range(symbol_ids.size() - 1)];
        pair    = {12'(account_group[account]), 14'(symbol)};
      end while (pair_count.exists(pair) && pair_count[pair] >= 15);
      if (!pair_count.exists(pair)) begin
        pair_count[pair] = 0;
        pair_sell[pair]  = 1'($urandom_range(1));
      end
      pair_count[pair]++;
      while (env.drv.queued > 32)
        @(posedge env.vif.clk);
      fields = random_order(account, symbol, pair_sell[pair], used);
      session_count[fields.session]++;
      placed_account.push_back(account);
      placed_symbol.push_back(symbol);
      expect_order(fields, SUR_RSN_NONE, $sformatf("order %0d", i));
    end
    env.wait_quiet();
    $display("[%0d] %0d orders sent in %0d cycles, %0d working, %0d handles free", env.vif.cycle, orders,
             longint'(env.vif.cycle) - started, env.model.index_map.size(), env.model.free_list.size());

    // one more, on a key whose buckets are not both full
    do
      fields = random_order(account_ids[0], symbol_ids[0], 1'b0, used);
    while (env.model.index_ways_of(0, env.model.index_set(env.model.index_key(fields.session, fields.clordid), 0))
             == 4'hF &&
           env.model.index_ways_of(1, env.model.index_set(env.model.index_key(fields.session, fields.clordid), 1))
             == 4'hF);
    pair_count[{12'(account_group[account_ids[0]]), 14'(symbol_ids[0])}]++;
    expect_order(fields, SUR_RSN_ORDERS_FULL, "one order more than the handles");
    env.wait_quiet();

    // counts
    index_sub    = '{0, 0};
    full_buckets = 0;
    foreach (env.model.ord[handle])
      if (env.model.ord[handle] != null)
        index_sub[env.model.ord[handle].index_sub]++;
    for (int sub = 0; sub < 2; sub++)
      for (int set = 0; set < env.cfg.index_sets; set++)
        if (env.model.index_ways_of(sub, set) == 4'hF)
          full_buckets++;
    $write("orders per session:");
    foreach (session_count[session])
      $write(" %0d", session_count[session]);
    $write("\n");
    $display("%0d orders: %0d accepted, INDEX_FULL %0d, ORDERS_FULL %0d, POSITION_FULL %0d, WASH_SET_FULL %0d, WASH_SIDE_FULL %0d, other rejects %0d",
             orders + 1, env.sb.accepted, env.sb.reason_seen[SUR_RSN_INDEX_FULL],
             env.sb.reason_seen[SUR_RSN_ORDERS_FULL], env.sb.reason_seen[SUR_RSN_POSITION_FULL],
             env.sb.reason_seen[SUR_RSN_WASH_SET_FULL], env.sb.reason_seen[SUR_RSN_WASH_SIDE_FULL],
             env.sb.rejected - env.sb.reason_seen[SUR_RSN_INDEX_FULL] - env.sb.reason_seen[SUR_RSN_ORDERS_FULL]
             - env.sb.reason_seen[SUR_RSN_POSITION_FULL] - env.sb.reason_seen[SUR_RSN_WASH_SET_FULL]
             - env.sb.reason_seen[SUR_RSN_WASH_SIDE_FULL]);
    $display("index: %0d entries in sub-table 0, %0d in sub-table 1, %0d of 2 x %0d buckets full; %0d positions, %0d group and symbol pairs",
             index_sub[0], index_sub[1], full_buckets, env.cfg.index_sets, env.model.pos.size(), env.model.wash.size());
    if (env.sb.accepted != orders || env.sb.rejected != 1 || env.sb.reason_seen[SUR_RSN_ORDERS_FULL] != 1)
      error($sformatf("%0d of %0d orders accepted and %0d rejected, expected all but the last accepted and the last ORDERS_FULL",
                      env.sb.accepted, orders + 1, env.sb.rejected));

    // Order records carry the index sub-table and way, so reading a sample of them checks the
    // placement against the model. Reading all 32K would take most of the run.
    for (int i = 0; i < 512; i++)
      env.table_read(SUR_TID_ORDER, 16'($urandom_range(env.cfg.orders - 1)), cmd);
    for (int i = 0; i < 256; i++) begin
      int pick = $urandom_range(placed_account.size() - 1);
      read_position(placed_account[pick], placed_symbol[pick]);
    end
    env.check_registers();
  endtask
endclass

function automatic sur_test sur_make_test(string name, sur_env env);
  case (name)
    "sanitizer": begin
      sur_test_sanitizer test = new(env);
      return test;
    end
    "reasons": begin
      sur_test_reasons test = new(env);
      return test;
    end
    "full": begin
      sur_test_full test = new(env);
      return test;
    end
    "random": begin
      sur_test_random test = new(env, 5000);
      return test;
    end
    "random_start": begin
      sur_test_random test = new(env, 1500);
      return test;
    end
    "throughput": begin
      sur_test_throughput test = new(env, 1);
      return test;
    end
    "throughput_spread": begin
      sur_test_throughput test = new(env, 128);
      return test;
    end
    "review": begin
      sur_test_review test = new(env);
      return test;
    end
    "limit_inflight": begin
      sur_test_limit_inflight test = new(env);
      return test;
    end
    "reset": begin
      sur_test_reset test = new(env);
      return test;
    end
    "event_port": begin
      sur_test_event_port test = new(env);
      return test;
    end
    "ecc": begin
      sur_test_ecc test = new(env);
      return test;
    end
    "place_orders": begin
      sur_test_place_orders test = new(env);
      return test;
    end
    default: begin
      sur_test test = sur_make_test_wash(name, env);
      if (test == null) test = sur_make_thr_test(name, env);
      if (test == null) test = sur_make_evt_test(name, env);
      if (test == null) test = sur_make_recov_test(name, env);
      if (test == null) test = sur_make_m2_test(name, env);
      if (test == null) test = sur_make_axil_test(name, env);
      if (test == null) test = sur_make_cover_test(name, env);
      if (test == null) test = sur_make_wash_rules_test(name, env);
      if (test == null) test = sur_make_fill_test(name, env);
      if (test == null) test = sur_make_dense_test(name, env);
      if (test == null) test = sur_make_wbuf_test(name, env);
      return test;
    end
  endcase
endfunction
