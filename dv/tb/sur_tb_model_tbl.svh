  // Table commands that restore or retire a word, and the refusal rules of every command.
  // Included inside the model class.

  // refused before launch: another table, the wrong direction, or beyond the full-size depth
  function bit tbl_refused(bit [3:0] table_id, bit write, bit [15:0] address);
    case (table_id)
      SUR_TID_ACCOUNT:  return address >= SUR_ACCOUNTS;
      SUR_TID_LIMIT:    return address >= SUR_LIMITS;
      SUR_TID_GROUP:    return address >= SUR_GROUPS;
      SUR_TID_SYMBOL:   return address >= SUR_SYMBOLS;
      SUR_TID_LOCK:     return address >= SUR_ACCOUNTS;
      SUR_TID_EXPOSURE: return address >= SUR_ACCOUNTS;
      SUR_TID_POSITION: return address >= SUR_ACCOUNTS;
      SUR_TID_ORDER:    return address >= SUR_ORDERS;
      SUR_TID_INDEX:    return !write || address[14:13] != 0;
      SUR_TID_WASH:     return address[14:12] != 0;
      SUR_TID_BUCKET:   return !write || address >= SUR_ACCOUNTS;
      SUR_TID_EXECID:   return !write || address >= SUR_EXECID_SETS;
      SUR_TID_LOCATE:   return !write || address >= SUR_ACCOUNTS;
      default:          return 1'b1;
    endcase
  endfunction

  // within the full-size depth but beyond the configured one
  function bit tbl_beyond_depth(bit [3:0] table_id, bit [15:0] address);
    case (table_id)
      SUR_TID_ACCOUNT, SUR_TID_LOCK, SUR_TID_EXPOSURE, SUR_TID_POSITION, SUR_TID_BUCKET, SUR_TID_LOCATE:
        return address >= cfg.accounts;
      SUR_TID_LIMIT:  return address >= cfg.limits;
      SUR_TID_GROUP:  return address >= cfg.groups;
      SUR_TID_SYMBOL: return address >= cfg.symbols;
      SUR_TID_ORDER:  return address >= cfg.orders;
      SUR_TID_INDEX:  return address[12:0] >= cfg.index_sets;
      SUR_TID_WASH:   return address[11:0] >= cfg.wash_sets;
      default:        return 1'b0;
    endcase
  endfunction

  // Launch of a WASH command or ORDER write between two packets, -1 when it is not known. It may
  // launch from accepted + cmd_latency on, in the first cycle that no packet takes.
  function longint cmd_launch(sur_cmd cmd);
    longint launch;
    if (!(cmd.table_id == SUR_TID_WASH || (cmd.table_id == SUR_TID_ORDER && cmd.write)))
      return -1;
    cmd_launch_seen = -1;
    if (cmd_latency < 0 || next_packet_launch < 0 || events_since_packet != 0)
      return -1;
    launch = (cmd.aw_cycle > cmd.w_cycle ? cmd.aw_cycle : cmd.w_cycle) + cmd_latency;
    if (launch == last_packet_launch)
      launch++;
    if (launch < last_packet_launch || launch >= next_packet_launch) begin
      model_error($sformatf("table %0d command written at %0d: launch %0d is not between the packets at %0d and %0d",
                            cmd.table_id, cmd.w_cycle, launch, last_packet_launch, next_packet_launch));
      return -1;
    end
    cmd_launch_seen = launch;
    return launch;
  endfunction

  function bit tbl_write_new(bit [3:0] table_id);
    return table_id inside {SUR_TID_EXPOSURE, SUR_TID_POSITION, SUR_TID_ORDER, SUR_TID_INDEX, SUR_TID_WASH,
                            SUR_TID_BUCKET, SUR_TID_EXECID, SUR_TID_LOCATE};
  endfunction

  // Counts and reports the errors of the words a command reads. Returns the kind per word.
  // A double-bit finding in a word that a write ahead replaced keeps kind 2 in kinds but is left out
  // of deciding.
  function void tbl_findings(sur_cmd cmd, bit [3:0] tables[$], bit [15:0] addresses[$], bit timed,
                             output int kinds[$], output bit deciding[$]);
    bit [31:0] stamp;
    int        kind;
    bit        decides;
    stamp = {16'(ctl_count), 16'(evt_count)};
    kinds.delete();
    deciding.delete();
    foreach (tables[i]) begin
      if (timed) begin
        kind = word_error(tables[i], addresses[i], decides);
      end else begin
        kind    = fault_at(tables[i], addresses[i]);
        decides = 1'b1;
      end
      kinds.push_back(kind);
      deciding.push_back(kind == 2 && decides);
      if (kind == 0)
        continue;
      capture_error(kind == 2, tables[i], addresses[i]);
      cmd.status_exp[kind == 2 ? SUR_TBL_ST_DOUBLE : SUR_TBL_ST_SINGLE] = 1'b1;
      cmd.alarms.push_back(memory_beat(kind == 2, tables[i], addresses[i], stamp));
    end
  endfunction

  // A write of EXPOSURE, POSITION, ORDER, INDEX, WASH, BUCKET or EXECID, or a LOCATE, that launched
  function void apply_tbl_write(sur_cmd cmd);
    bit [15:0] address;
    bit [3:0]  tables[$];
    bit [15:0] addresses[$];
    int        kinds[$];
    bit        deciding[$];
    int        loc_entry;
    int        way;
    bit        loc_double;
    bit        timed;
    longint    launch;
    bit [27:0] pkey;
    bit [67:0] ikey;

    address        = cmd.addr;
    cmd.status_exp = '0;
    cmd.read_exp   = '0;
    cmd.read_mask  = '0;
    cmd.alarms.delete();
    launch = cmd_launch(cmd);
    timed  = launch >= 0;
    if (timed)
      begin_op(launch, 1'b0, 1'b1);

    // words read
    way = cmd.data[SUR_WR_SEL_WAY +: 3];
    case (cmd.table_id)
      SUR_TID_EXPOSURE, SUR_TID_INDEX: begin
        tables.push_back(cmd.table_id);
        addresses.push_back(address);
      end
      SUR_TID_WASH: begin
        tables.push_back(SUR_TID_WASH);
        addresses.push_back(address);
        tables.push_back(PAYLOAD);
        addresses.push_back(payload_address(address[15], address[11:0], way));
      end
      // a retire reads the index buckets of the key it names, not the record it overwrites
      SUR_TID_ORDER: begin
        ikey = index_key(cmd.data[SUR_ORD_SESSION +: 4], cmd.data[SUR_ORD_CLORDID +: 64]);
        for (int sub = 0; sub < 2; sub++) begin
          tables.push_back(SUR_TID_INDEX);
          addresses.push_back(16'(sub << 15 | index_set(ikey, sub)));
        end
      end
      SUR_TID_POSITION, SUR_TID_LOCATE: begin
        pkey = pos_key(address, cmd.data[SUR_PW_SYMBOL +: 16]);
        for (int sub = 0; sub < 2; sub++) begin
          tables.push_back(SUR_TID_POSITION);
          addresses.push_back(16'(sub << 15 | pos_set(pkey, sub)));
        end
      end
      default: ;
    endcase
    // a retire reads WASH_LOC and the payload word it names, as a close does
    loc_entry = -1;
    if (cmd.table_id == SUR_TID_ORDER && wash_loc_key.exists(address)) begin
      loc_entry = tables.size();
      tables.push_back(SUR_TID_WASH_LOC);
      addresses.push_back(address);
      if (wash_loc_place.exists(address) && fault_at(SUR_TID_WASH_LOC, address) != 2) begin
        tables.push_back(PAYLOAD);
        addresses.push_back(wash_loc_place[address]);
      end
    end
    tbl_findings(cmd, tables, addresses, timed, kinds, deciding);
    loc_double = 1'b0;
    for (int i = loc_entry; i >= 0 && i < kinds.size(); i++)
      loc_double |= deciding[i];

    case (cmd.table_id)
      SUR_TID_EXPOSURE: begin
        expo[address] = cmd.data[SUR_EXP_W-1:0];
        rewrite(SUR_TID_EXPOSURE, address);
      end
      SUR_TID_POSITION: position_write(cmd, pkey, kinds);
      SUR_TID_LOCATE:   locate_add(cmd, pkey, kinds);
      SUR_TID_ORDER:    retire_handle(address, cmd.data, loc_double);
      SUR_TID_INDEX:    if (kinds[0] == 2) index_clear_way0(address[15], address[12:0]);
      SUR_TID_WASH: begin
        if (deciding[0]) begin
          for (int other = 0; other < SUR_WASH_WAYS; other++)
            wash_clear_way(address[15], address[11:0], other);
          rewrite(SUR_TID_WASH, address);
          tag_way.delete(fault_key(SUR_TID_WASH, address));
        end else begin
          wash_clear_way(address[15], address[11:0], way);
        end
      end
      SUR_TID_BUCKET: begin
        foreach (thr.lines[i]) begin
          thr.lines[i].acct_deficit.delete(address);
          thr.lines[i].acct_mark.delete(address);
        end
        thr.print_symbol.delete(address);
        thr.print_side.delete(address);
        thr.print_qty.delete(address);
        thr.print_price.delete(address);
        thr.print_time.delete(address);
        rewrite(SUR_TID_BUCKET, address);
      end
      SUR_TID_EXECID: begin
        for (int way = 0; way < SUR_EXECID_WAYS; way++)
          execid_filter.delete(SUR_EXECID_WAYS * address + way);
        execid_next.delete(address);
        rewrite(SUR_TID_EXECID, address);
      end
      default: ;
    endcase

    tbl_status  = cmd.status_exp;
    cmd.applied = 1'b1;
    ctl_count++;
  endfunction

  // POSITION write: the pair's way, else where a new key goes, else NOT_FOUND. The set that holds
  // the pair, or for a new pair a candidate set, sub-table 0 first, is rewritten with the pair
  // alone in way 0 when it reads with a double-bit error.
  function void position_write(sur_cmd cmd, bit [27:0] pkey, int kinds[$]);
    sur_position_rec prec;
    int              sub;
    int              set;
    prec = pos.exists(pkey) ? pos[pkey] : null;
    sub  = -1;
    if (prec != null && kinds[prec.sub] == 2)
      sub = prec.sub;
    else if (prec == null && (kinds[0] == 2 || kinds[1] == 2))
      sub = kinds[0] == 2 ? 0 : 1;
    if (sub >= 0) begin
      set = pos_set(pkey, sub);
      foreach (pos[key])
        if (pos[key].sub == sub && pos[key].set == set)
          pos.delete(key);
      prec     = new();
      prec.sub = sub[0];
      prec.set = set;
      prec.way = 0;
      pos[pkey] = prec;
      pos_ways[sub * cfg.pos_sets + set] = 4'b0001;
    end else if (prec == null) begin
      if (pos_ways_of(0, pos_set(pkey, 0)) == 4'hF && pos_ways_of(1, pos_set(pkey, 1)) == 4'hF) begin
        cmd.status_exp[SUR_TBL_ST_NOT_FOUND] = 1'b1;
        return;
      end
      prec = insert_position(pkey);
    end
    prec.net       = cmd.data[SUR_POS_NET +: 64];
    prec.open_buy  = cmd.data[SUR_POS_OPEN_BUY +: 64];
    prec.open_sell = cmd.data[SUR_POS_OPEN_SELL +: 64];
    prec.locate    = cmd.data[SUR_POS_LOCATE +: 48];
    prec.open_short = cmd.data[SUR_POS_OPEN_SHORT +: 48];
    rewrite(SUR_TID_POSITION, 16'(prec.sub << 15 | prec.set));
  endfunction

  // LOCATE: adds the delta where the pair is found in a readable set. A pair not found is created
  // only when neither candidate set reads with a double-bit error, because a delta cannot rebuild
  // a set.
  function void locate_add(sur_cmd cmd, bit [27:0] pkey, int kinds[$]);
    sur_position_rec  prec;
    bit signed [47:0] delta;
    delta = cmd.data[SUR_LC_DELTA +: 48];
    prec  = pos.exists(pkey) ? pos[pkey] : null;
    if (prec != null && kinds[prec.sub] == 2)
      prec = null;
    if (prec == null) begin
      if (kinds[0] == 2 || kinds[1] == 2)
        return;
      if (pos_ways_of(0, pos_set(pkey, 0)) == 4'hF && pos_ways_of(1, pos_set(pkey, 1)) == 4'hF) begin
        cmd.status_exp[SUR_TBL_ST_NOT_FOUND] = 1'b1;
        return;
      end
      prec = insert_position(pkey);
    end
    prec.locate = sur_locate_add(prec.locate, {delta[47], delta});
    rewrite(SUR_TID_POSITION, 16'(prec.sub << 15 | prec.set));
  endfunction

  // ORDER write: a live handle leaves service until the next reset, and a free one keeps its
  // place in the free list
  function void retire_handle(int handle, bit [511:0] data, bit loc_double);
    sur_order_rec old_rec;
    sur_order_rec rec;
    bit [67:0]    ikey;
    old_rec = ord.exists(handle) ? ord[handle] : null;
    ikey    = index_key(data[SUR_ORD_SESSION +: 4], data[SUR_ORD_CLORDID +: 64]);
    if (old_rec != null && index_map.exists(ikey) && index_map[ikey] == handle) begin
      int       set  = index_set(ikey, old_rec.index_sub);
      bit [3:0] ways = index_ways_of(old_rec.index_sub, set);
      ways[old_rec.index_way] = 1'b0;
      index_ways[old_rec.index_sub * cfg.index_sets + set] = ways;
      index_map.delete(ikey);
    end
    if (!loc_double)
      free_wash_slot(handle);
    wash_loc_key.delete(handle);
    wash_loc_slot.delete(handle);
    wash_loc_place.delete(handle);
    rewrite(SUR_TID_WASH_LOC, 16'(handle));

    rec         = new();
    rec.state   = SUR_ST_FREE;
    rec.gen     = data[SUR_ORD_GEN +: 17] + 17'd1;
    // A handle that no order held keeps the generation of its place in the free list.
    if (old_rec != null && old_rec.state != SUR_ST_FREE)
      gen[handle] = rec.gen;
    ord[handle] = rec;
    rewrite(SUR_TID_ORDER, 16'(handle));
  endfunction

  // The testbench injects an INDEX error into way 0 of the bucket, so way 0 is the way cleared. It
  // stays taken by an entry that no key finds, and the order found there leaves the key map.
  function void index_clear_way0(bit sub, int set);
    bit [67:0] found[$];
    bit [3:0]  ways;
    foreach (index_map[key])
      if (ord.exists(index_map[key]) && ord[index_map[key]].index_sub == sub &&
          ord[index_map[key]].index_way == 0 && index_set(key, sub) == set)
        found.push_back(key);
    foreach (found[i])
      index_map.delete(found[i]);
    ways = index_ways_of(sub, set);
    ways[0] = 1'b1;
    index_ways[sub * cfg.index_sets + set] = ways;
    rewrite(SUR_TID_INDEX, 16'(sub << 15 | set));
  endfunction

  // The slots of an emptied way stay with their orders, which free nothing when they close. The
  // tag and the payload word of the way are written whether it held an entry or not.
  function void wash_clear_way(bit sub, int set, int way);
    int       place;
    bit [7:0] ways;
    place = wash_place(sub, set, way);
    rewrite_tag(sub, set, way);
    rewrite(PAYLOAD, payload_address(sub, set, way));
    if (!wash_at.exists(place))
      return;
    wash_moved(wash[wash_at[place]], 1'b0);
    wash.delete(wash_at[place]);
    wash_at.delete(place);
    ways = wash_ways_of(sub, set);
    ways[way] = 1'b0;
    wash_ways[sub * cfg.wash_sets + set] = ways;
  endfunction
