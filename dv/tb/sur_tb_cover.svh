// Cover points of the top-level testbench, sampled by the scoreboard and the monitor

class sur_coverage;
  // Every cross here is plain and the hits are read from the coverage database, because binsof
  // is ignored and get_coverage() returns 0 under Verilator.

  // ingress framing
  longint last_truncated_cycle;

  // a replace and a fill of the same order, adjacent in launch order
  bit [31:0]   replace_token;
  int unsigned replace_evt;
  longint      replace_cycle;
  bit [31:0]   fill_token;
  int unsigned fill_op;
  longint      fill_cycle;

  // the pair of a short sale that a fill is about to meet
  bit          fill_short;
  bit [27:0]   fill_pair;

  // the pair of a LOCATE command before the model applies it
  bit          locate_existed;
  bit          locate_own_double;

  // Hits of every bin as the testbench counts them, printed by summary(). The simulator of make
  // test gives a covergroup's figures only as totals, which summary() prints beside them.
  int    hits[string];
  string bin_names[$];

  covergroup cg_verdict with function sample(bit [7:0] reason, bit [7:0] msg, int beats, int ctl_step);
    cp_reason: coverpoint reason {
      bins accepted    = {8'h00};
      bins sanitizer[] = {[8'h01:8'h0D]};
      bins later[]     = {[8'h10:8'h34]};
    }
    cp_kind: coverpoint msg {
      bins new_order = {SUR_MSG_NEW};
      bins cancel    = {SUR_MSG_CANCEL};
      bins replace   = {SUR_MSG_REPLACE};
      bins other     = {[8'h00:8'h00], [8'h04:8'hFF]};
    }
    cp_beats: coverpoint beats {
      bins one   = {1};
      bins two   = {2};
      bins three = {3};
      bins more  = {[4:64]};
    }
    cp_ctl_step: coverpoint ctl_step {
      bins none = {0};
      bins one  = {1};
      bins more = {[2:1000]};
    }
  endgroup

  // Policy 3 acts as REJECT_NEW. A crossing order gets WASH_RETRY under CANCEL_OLD and WASH_CROSS
  // otherwise, so both count as crossed here. A short sale is a sell.
  covergroup cg_wash with function sample(bit [1:0] policy, bit [7:0] reason, bit sell);
    cp_policy: coverpoint policy {
      bins reject_new = {SUR_POLICY_REJECT_NEW};
      bins cancel_old = {SUR_POLICY_CANCEL_OLD};
      bins both       = {SUR_POLICY_BOTH};
      bins value_3    = {2'd3};
    }
    cp_outcome: coverpoint reason {
      bins passed    = {SUR_RSN_NONE};
      bins crossed   = {SUR_RSN_WASH_CROSS, SUR_RSN_WASH_RETRY};
      bins pending   = {SUR_RSN_WASH_PENDING};
      bins side_full = {SUR_RSN_WASH_SIDE_FULL};
      bins set_full  = {SUR_RSN_WASH_SET_FULL};
    }
    cp_side: coverpoint sell {
      bins buy  = {1'b0};
      bins sell = {1'b1};
    }
    x_policy_outcome: cross cp_policy, cp_outcome;
    x_outcome_side: cross cp_outcome, cp_side;
  endgroup

  // NEW, CANCEL and REPLACE with a legal side code, once the descriptor has passed its framing and CRC
  covergroup cg_side with function sample(bit [7:0] msg, bit [7:0] side, bit accepted);
    cp_kind: coverpoint msg {
      bins new_order = {SUR_MSG_NEW};
      bins cancel    = {SUR_MSG_CANCEL};
      bins replace   = {SUR_MSG_REPLACE};
    }
    cp_side: coverpoint side {
      bins buy   = {SUR_SIDE_BUY};
      bins sell  = {SUR_SIDE_SELL};
      bins short = {SUR_SIDE_SHORT};
    }
    cp_verdict: coverpoint accepted {
      bins accepted = {1'b1};
      bins rejected = {1'b0};
    }
    x_kind_side_verdict: cross cp_kind, cp_side, cp_verdict;
  endgroup

  // the side code of every gate cancel on egress
  covergroup cg_gate with function sample(bit [7:0] side);
    cp_side: coverpoint side {
      bins buy   = {SUR_SIDE_BUY};
      bins sell  = {SUR_SIDE_SELL};
      bins short = {SUR_SIDE_SHORT};
    }
  endgroup

  // alarms and notices on the reject stream, and the table of every memory-error report
  covergroup cg_report with function sample(bit [7:0] code, bit [3:0] table_id, bit memory);
    cp_code: coverpoint code {
      bins codes[] = {[SUR_RSN_EV_GARBAGE:SUR_RSN_ECC_DOUBLE]};
    }
    cp_finding: coverpoint code iff (memory) {
      bins single = {SUR_RSN_ECC_SINGLE};
      bins double = {SUR_RSN_ECC_DOUBLE};
    }
    cp_table: coverpoint table_id iff (memory) {
      bins tables[] = {[SUR_TID_ACCOUNT:SUR_TID_WASH_LOC]};
    }
    x_finding_table: cross cp_finding, cp_table;
  endgroup

  covergroup cg_cmd with function sample(bit [3:0] table_id, bit write, bit [4:0] status);
    cp_table: coverpoint table_id {
      bins tables[] = {[0:7]};
      bins wash     = {SUR_TID_WASH};
      bins other    = {8, 9, [11:15]};
    }
    cp_write: coverpoint write;
    cp_status: coverpoint status {
      bins done      = {5'b00000};
      bins double    = {5'b00010};
      bins single    = {5'b00100};
      bins not_found = {5'b01000};
      bins refused   = {5'b10000};
    }
    x_table_write: cross cp_table, cp_write;
  endgroup

  // Outcomes of the LOCATE command. A pair counts as found only in a set that reads without a
  // double-bit error.
  covergroup cg_locate with function sample(int outcome);
    cp_outcome: coverpoint outcome {
      bins found        = {0};
      bins created      = {1};
      bins found_double = {2};
      bins double       = {3};
      bins not_found    = {4};
      bins bad_write    = {5};
      bins bad_read     = {6};
    }
  endgroup

  covergroup cg_axil with function sample(bit write, bit [1:0] resp);
    cp_write: coverpoint write {
      bins read  = {1'b0};
      bins write = {1'b1};
    }
    cp_resp: coverpoint resp {
      bins okay   = {2'b00};
      bins slverr = {2'b10};
    }
    x_write_resp: cross cp_write, cp_resp;
  endgroup

  // Cases named in the test plan, one bin each
  covergroup cg_case with function sample(int kind);
    cp_case: coverpoint kind {
      bins truncated_then_descriptor = {0};
      bins fill_then_replace         = {1};
      bins replace_then_fill         = {2};
      bins group_move_working        = {3};
      bins buy_limit_below_exposure  = {4};
      bins sell_limit_below_exposure = {5};
      bins event_queue_mark          = {6};
      bins locate_over_cross         = {7};
      bins long_sale_over_cross      = {8};
      bins fill_locate_below_zero    = {9};
    }
  endgroup

  // The write-buffer stall of each unit's tables, as the unit raises it
  covergroup cg_stall with function sample(int unit);
    cp_unit: coverpoint unit {
      bins map   = {0};
      bins arith = {1};
      bins wot   = {2};
      bins exp   = {3};
      bins wsh   = {4};
      bins thr   = {5};
    }
  endgroup

  function new();
    cg_verdict = new();
    cg_wash    = new();
    cg_report  = new();
    cg_cmd     = new();
    cg_side    = new();
    cg_gate    = new();
    cg_locate  = new();
    cg_axil    = new();
    cg_case    = new();
    cg_stall   = new();
    last_truncated_cycle = -10;
    replace_evt          = '1;
    replace_cycle        = -100;
    fill_op              = 32'hFFFF_FFFE;
    fill_cycle           = -100;
    declare_bins();
  endfunction

  // A verdict. Reasons up to TUSER_ERROR are the framing ones. The model is read for the wash
  // entry of the packet's group, which a LOCATE or LONG_SALE reject leaves as it found it.
  function void verdict(sur_packet packet, bit [7:0] reason, int ctl_step, bit [1:0] policy, int unsigned evt,
                        bit [31:0] orig_token, sur_model model, bit [11:0] group);
    bit [511:0] desc;
    bit [7:0]   msg;
    bit [7:0]   side;
    desc = {packet.beats[packet.beats.size() > 1 ? 1 : 0].data, packet.beats[0].data};
    msg  = desc[SUR_D_MSG +: 8];
    side = desc[SUR_D_SIDE +: 8];
    take_verdict(reason, msg, packet.beats.size(), ctl_step);
    if ((msg == SUR_MSG_NEW || msg == SUR_MSG_REPLACE) &&
        (reason == SUR_RSN_NONE || (reason >= SUR_RSN_WASH_SET_FULL && reason <= SUR_RSN_WASH_RETRY)))
      take_wash(policy, reason, side == SUR_SIDE_SELL || side == SUR_SIDE_SHORT);
    if (msg >= SUR_MSG_NEW && msg <= SUR_MSG_REPLACE && side >= SUR_SIDE_BUY && side <= SUR_SIDE_SHORT &&
        (reason == SUR_RSN_NONE || reason > SUR_RSN_CRC))
      take_side(msg, side, reason == SUR_RSN_NONE);

    // short and long sales rejected ahead of a wash cross
    if ((reason == SUR_RSN_LOCATE || reason == SUR_RSN_LONG_SALE) && crosses_resting(desc, model, group))
      take_case(reason == SUR_RSN_LOCATE ? 7 : 8);

    if (reason == SUR_RSN_TRUNCATED)
      last_truncated_cycle = packet.last_cycle;
    else if (packet.first_cycle == last_truncated_cycle + 1 && packet.beats.size() == 2 &&
             reason != SUR_RSN_CRC && reason != SUR_RSN_TUSER_ERROR)
      take_case(0);

    if (msg == SUR_MSG_REPLACE && reason == SUR_RSN_NONE) begin
      replace_token = orig_token;
      replace_evt   = evt;
      replace_cycle = packet.last_cycle;
      if (fill_op + 1 == evt && fill_token == replace_token && near(fill_cycle, replace_cycle))
        take_case(1);
    end
  endfunction

  // An order that would cross a live order of the other side in its group's wash entry
  function bit crosses_resting(bit [511:0] desc, sur_model model, bit [11:0] group);
    bit [25:0]        key;
    bit               sell;
    bit               market;
    bit signed [63:0] price;
    sur_wash_entry    entry;
    key = model.wash_key(group, desc[SUR_D_SYMBOL +: 16]);
    if (!model.wash.exists(key))
      return 1'b0;
    entry  = model.wash[key];
    sell   = desc[SUR_D_SIDE +: 8] != SUR_SIDE_BUY;
    market = desc[SUR_D_ORD_TYPE +: 8] == SUR_ORD_MARKET;
    price  = desc[SUR_D_PRICE +: 64];
    for (int slot = 0; slot < 16; slot++) begin
      int index = (sell ? 0 : 16) + slot;
      if (!entry.slot_valid[index])
        continue;
      if (market || entry.slot_market[index])
        return 1'b1;
      if (sell ? $signed(entry.slot_price[index]) >= price : $signed(entry.slot_price[index]) <= price)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // An event operation before the model applies it
  function void event_ahead(bit [255:0] data, sur_model model);
    bit [31:0] token;
    int        handle;
    token      = data[SUR_E_TOKEN +: 32];
    handle     = token[14:0];
    fill_short = data[SUR_E_TYPE +: 8] == SUR_EV_FILL && model.ord.exists(handle) &&
                 model.token_of(handle) == token && model.ord[handle].short_sale;
    if (fill_short)
      fill_pair = model.pos_key(model.ord[handle].account, model.ord[handle].symbol);
  endfunction

  // An event operation as the model applies it, with its place in launch order
  function void event_op(bit [255:0] data, int unsigned op_index, longint cycle, sur_model model);
    if (data[SUR_E_TYPE +: 8] != SUR_EV_FILL)
      return;
    if (fill_short && model.pos.exists(fill_pair) && model.pos[fill_pair].locate < 0)
      take_case(9);
    fill_short = 1'b0;
    fill_token = data[SUR_E_TOKEN +: 32];
    fill_op    = op_index;
    fill_cycle = cycle;
    if (op_index == replace_evt && fill_token == replace_token && near(fill_cycle, replace_cycle))
      take_case(2);
  endfunction

  // The fill's last beat and the replace's last beat within a few cycles, so that they launch in
  // neighbouring slots
  function bit near(longint a, longint b);
    return a - b <= 3 && b - a <= 3;
  endfunction

  function void report(bit [127:0] beat);
    bit [7:0] code;
    if (beat[SUR_R_KIND +: 8] == SUR_RJ_REJECT)
      return;
    code = beat[SUR_R_REASON +: 8];
    take_report(code, beat[SUR_R_DETAIL + 16 +: 4], code == SUR_RSN_ECC_SINGLE || code == SUR_RSN_ECC_DOUBLE);
  endfunction

  function void command(sur_cmd cmd);
    take_cmd(cmd.table_id, cmd.write, cmd.status_obs & 5'b11110);
    if (cmd.table_id == SUR_TID_LOCATE && cmd.index < 0)
      take_locate(cmd.write ? 5 : 6);
  endfunction

  // A launched command once the model has applied it. The found flags of a LOCATE were taken
  // before, because the command may create the pair.
  function void table_applied(sur_cmd cmd);
    if (cmd.table_id != SUR_TID_LOCATE)
      return;
    if (cmd.status_exp[SUR_TBL_ST_BAD_CMD])
      take_locate(5);
    else if (cmd.status_exp[SUR_TBL_ST_DOUBLE])
      take_locate(locate_existed && !locate_own_double ? 2 : 3);
    else if (cmd.status_exp[SUR_TBL_ST_NOT_FOUND])
      take_locate(4);
    else
      take_locate(locate_existed ? 0 : 1);
  endfunction

  // A table write about to be applied by the model. An ACCOUNT write that moves an account with
  // working orders, or a LIMIT write below the exposure of an account that uses the limit, while
  // packets are in flight.
  function void table_write(sur_cmd cmd, sur_model model, bit in_flight);
    if (!cmd.write)
      return;
    if (cmd.table_id == SUR_TID_LOCATE) begin
      bit [27:0] key = model.pos_key(cmd.addr, cmd.data[SUR_PW_SYMBOL +: 16]);
      locate_existed    = model.pos.exists(key);
      locate_own_double = locate_existed &&
                          model.fault_at(SUR_TID_POSITION, 16'(model.pos[key].sub << 15 | model.pos[key].set)) == 2;
    end
    if (cmd.table_id == SUR_TID_ACCOUNT) begin
      sur_exposure_t exposure = model.exposure_of(cmd.addr);
      bit [SUR_ACC_W-1:0] record = model.account_of(cmd.addr);
      if (exposure.working != 0 && record[SUR_ACC_GROUP +: 12] != cmd.data[SUR_ACC_GROUP +: 12])
        take_case(3);
    end
    if (cmd.table_id == SUR_TID_LIMIT && in_flight) begin
      bit [63:0] max_buy  = cmd.data[SUR_LIM_MAX_BUY +: 64];
      bit [63:0] max_sell = cmd.data[SUR_LIM_MAX_SELL +: 64];
      bit        buy_below;
      bit        sell_below;
      buy_below  = 1'b0;
      sell_below = 1'b0;
      foreach (model.acct_rec[account])
        if (model.acct_rec[account][SUR_ACC_LIMIT +: 12] == cmd.addr[11:0] && model.expo.exists(account)) begin
          buy_below  |= model.expo[account].open_buy > max_buy;
          sell_below |= model.expo[account].open_sell > max_sell;
        end
      if (buy_below)
        take_case(4);
      if (sell_below)
        take_case(5);
    end
  endfunction

  function void gate_cancel(bit [255:0] data);
    take_gate(data[SUR_G_SIDE +: 8]);
  endfunction

  function void axil(bit write, bit [1:0] resp);
    take_axil(write, resp);
  endfunction

  // Design flags that the ports show only together, sampled each cycle they are up
  function void stalls(bit event_mark, bit [5:0] unit_stall);
    if (event_mark)
      take_case(6);
    for (int unit = 0; unit < 6; unit++)
      if (unit_stall[unit])
        take_stall(unit);
  endfunction
  // Bin names, as the covergroups above define the bins. An empty name is no bin.

  function string reason_bin(bit [7:0] reason);
    if (reason == 8'h00)
      return "accepted";
    if (reason >= 8'h01 && reason <= 8'h0D)
      return $sformatf("sanitizer[%02h]", reason);
    if (reason >= 8'h10 && reason <= 8'h34)
      return $sformatf("later[%02h]", reason);
    return "";
  endfunction

  function string kind_bin(bit [7:0] msg);
    case (msg)
      SUR_MSG_NEW:     return "new_order";
      SUR_MSG_CANCEL:  return "cancel";
      SUR_MSG_REPLACE: return "replace";
      default:         return "other";
    endcase
  endfunction

  function string beats_bin(int beats);
    if (beats == 1)
      return "one";
    if (beats == 2)
      return "two";
    if (beats == 3)
      return "three";
    return beats >= 4 && beats <= 64 ? "more" : "";
  endfunction

  function string step_bin(int step);
    if (step == 0)
      return "none";
    if (step == 1)
      return "one";
    return step >= 2 && step <= 1000 ? "more" : "";
  endfunction

  function string policy_bin(bit [1:0] policy);
    case (policy)
      SUR_POLICY_REJECT_NEW: return "reject_new";
      SUR_POLICY_CANCEL_OLD: return "cancel_old";
      SUR_POLICY_BOTH:       return "both";
      default:               return "value_3";
    endcase
  endfunction

  function string outcome_bin(bit [7:0] reason);
    case (reason)
      SUR_RSN_NONE:                          return "passed";
      SUR_RSN_WASH_CROSS, SUR_RSN_WASH_RETRY: return "crossed";
      SUR_RSN_WASH_PENDING:                  return "pending";
      SUR_RSN_WASH_SIDE_FULL:                return "side_full";
      SUR_RSN_WASH_SET_FULL:                 return "set_full";
      default:                               return "";
    endcase
  endfunction

  function string table_bin(bit [3:0] table_id);
    return table_id <= SUR_TID_WASH_LOC ? $sformatf("tables[%0d]", table_id) : "";
  endfunction

  function string cmd_table_bin(bit [3:0] table_id);
    if (table_id <= 7)
      return $sformatf("tables[%0d]", table_id);
    return table_id == SUR_TID_WASH ? "wash" : "other";
  endfunction

  function string status_bin(bit [4:0] status);
    case (status)
      5'b00000: return "done";
      5'b00010: return "double";
      5'b00100: return "single";
      5'b01000: return "not_found";
      5'b10000: return "refused";
      default:  return "";
    endcase
  endfunction

  function string side_bin(bit [7:0] side);
    case (side)
      SUR_SIDE_BUY:   return "buy";
      SUR_SIDE_SELL:  return "sell";
      SUR_SIDE_SHORT: return "short";
      default:        return "";
    endcase
  endfunction

  function string locate_bin(int outcome);
    string names[7] = '{"found", "created", "found_double", "double", "not_found", "bad_write", "bad_read"};
    return outcome >= 0 && outcome < 7 ? names[outcome] : "";
  endfunction

  function string case_bin(int kind);
    string names[10] = '{"truncated_then_descriptor", "fill_then_replace", "replace_then_fill", "group_move_working",
                         "buy_limit_below_exposure", "sell_limit_below_exposure", "event_queue_mark",
                         "locate_over_cross", "long_sale_over_cross", "fill_locate_below_zero"};
    return kind >= 0 && kind < 10 ? names[kind] : "";
  endfunction

  function string unit_bin(int unit);
    string names[6] = '{"map", "arith", "wot", "exp", "wsh", "thr"};
    return unit >= 0 && unit < 6 ? names[unit] : "";
  endfunction

  function void declare(string name);
    hits[name] = 0;
    bin_names.push_back(name);
  endfunction

  function void hit(string point, string bin);
    string name;
    if (bin == "")
      return;
    name = {point, ".", bin};
    if (!hits.exists(name))
      $error("cover: %s is no bin of %s", bin, point);
    else
      hits[name]++;
  endfunction

  function void cross_hit(string point, string first, string second);
    if (first != "" && second != "")
      hit(point, {first, ".", second});
  endfunction

  function void declare_bins();
    string outcomes[5] = '{"passed", "crossed", "pending", "side_full", "set_full"};
    string policies[4] = '{"reject_new", "cancel_old", "both", "value_3"};
    string findings[2] = '{"single", "double"};
    string statuses[5] = '{"done", "double", "single", "not_found", "refused"};
    string kinds[4]    = '{"new_order", "cancel", "replace", "other"};
    string counts[4]   = '{"one", "two", "three", "more"};
    string steps[3]    = '{"none", "one", "more"};
    declare("cg_verdict.cp_reason.accepted");
    for (int r = 8'h01; r <= 8'h0D; r++)
      declare({"cg_verdict.cp_reason.", reason_bin(r)});
    for (int r = 8'h10; r <= 8'h34; r++)
      declare({"cg_verdict.cp_reason.", reason_bin(r)});
    foreach (kinds[i])
      declare({"cg_verdict.cp_kind.", kinds[i]});
    foreach (counts[i])
      declare({"cg_verdict.cp_beats.", counts[i]});
    foreach (steps[i])
      declare({"cg_verdict.cp_ctl_step.", steps[i]});
    foreach (policies[p])
      declare({"cg_wash.cp_policy.", policies[p]});
    foreach (outcomes[o])
      declare({"cg_wash.cp_outcome.", outcomes[o]});
    declare("cg_wash.cp_side.buy");
    declare("cg_wash.cp_side.sell");
    foreach (policies[p])
      foreach (outcomes[o])
        declare({"cg_wash.x_policy_outcome.", policies[p], ".", outcomes[o]});
    foreach (outcomes[o]) begin
      declare({"cg_wash.x_outcome_side.", outcomes[o], ".buy"});
      declare({"cg_wash.x_outcome_side.", outcomes[o], ".sell"});
    end
    for (int code = SUR_RSN_EV_GARBAGE; code <= SUR_RSN_ECC_DOUBLE; code++)
      declare($sformatf("cg_report.cp_code.codes[%02h]", code));
    foreach (findings[f])
      declare({"cg_report.cp_finding.", findings[f]});
    for (int t = SUR_TID_ACCOUNT; t <= SUR_TID_WASH_LOC; t++)
      declare({"cg_report.cp_table.", table_bin(t)});
    foreach (findings[f])
      for (int t = SUR_TID_ACCOUNT; t <= SUR_TID_WASH_LOC; t++)
        declare({"cg_report.x_finding_table.", findings[f], ".", table_bin(t)});
    for (int t = 0; t <= 8; t++)
      declare({"cg_cmd.cp_table.", cmd_table_bin(t == 8 ? SUR_TID_WASH : t)});
    declare("cg_cmd.cp_table.other");
    declare("cg_cmd.cp_write.auto[0]");
    declare("cg_cmd.cp_write.auto[1]");
    foreach (statuses[i])
      declare({"cg_cmd.cp_status.", statuses[i]});
    for (int t = 0; t <= 9; t++) begin
      string name = t <= 7 ? $sformatf("tables[%0d]", t) : (t == 8 ? "wash" : "other");
      declare({"cg_cmd.x_table_write.", name, ".auto[0]"});
      declare({"cg_cmd.x_table_write.", name, ".auto[1]"});
    end
    for (int k = SUR_MSG_NEW; k <= SUR_MSG_REPLACE; k++)
      declare({"cg_side.cp_kind.", kind_bin(k)});
    for (int side = SUR_SIDE_BUY; side <= SUR_SIDE_SHORT; side++)
      declare({"cg_side.cp_side.", side_bin(side)});
    declare("cg_side.cp_verdict.accepted");
    declare("cg_side.cp_verdict.rejected");
    for (int k = SUR_MSG_NEW; k <= SUR_MSG_REPLACE; k++)
      for (int side = SUR_SIDE_BUY; side <= SUR_SIDE_SHORT; side++) begin
        declare({"cg_side.x_kind_side_verdict.", kind_bin(k), ".", side_bin(side), ".accepted"});
        declare({"cg_side.x_kind_side_verdict.", kind_bin(k), ".", side_bin(side), ".rejected"});
      end
    for (int side = SUR_SIDE_BUY; side <= SUR_SIDE_SHORT; side++)
      declare({"cg_gate.cp_side.", side_bin(side)});
    for (int outcome = 0; outcome < 7; outcome++)
      declare({"cg_locate.cp_outcome.", locate_bin(outcome)});
    declare("cg_axil.cp_write.read");
    declare("cg_axil.cp_write.write");
    declare("cg_axil.cp_resp.okay");
    declare("cg_axil.cp_resp.slverr");
    foreach (findings[f]) begin
      declare({"cg_axil.x_write_resp.read.", f == 0 ? "okay" : "slverr"});
      declare({"cg_axil.x_write_resp.write.", f == 0 ? "okay" : "slverr"});
    end
    for (int kind = 0; kind < 10; kind++)
      declare({"cg_case.cp_case.", case_bin(kind)});
    for (int unit = 0; unit < 6; unit++)
      declare({"cg_stall.cp_unit.", unit_bin(unit)});
  endfunction

  // each covergroup's sample, with the tally of its bins

  function void take_verdict(bit [7:0] reason, bit [7:0] msg, int beats, int ctl_step);
    cg_verdict.sample(reason, msg, beats, ctl_step);
    hit("cg_verdict.cp_reason", reason_bin(reason));
    hit("cg_verdict.cp_kind", kind_bin(msg));
    hit("cg_verdict.cp_beats", beats_bin(beats));
    hit("cg_verdict.cp_ctl_step", step_bin(ctl_step));
  endfunction

  function void take_wash(bit [1:0] policy, bit [7:0] reason, bit sell);
    cg_wash.sample(policy, reason, sell);
    hit("cg_wash.cp_policy", policy_bin(policy));
    hit("cg_wash.cp_outcome", outcome_bin(reason));
    hit("cg_wash.cp_side", sell ? "sell" : "buy");
    cross_hit("cg_wash.x_policy_outcome", policy_bin(policy), outcome_bin(reason));
    cross_hit("cg_wash.x_outcome_side", outcome_bin(reason), sell ? "sell" : "buy");
  endfunction

  function void take_report(bit [7:0] code, bit [3:0] table_id, bit memory);
    string finding;
    cg_report.sample(code, table_id, memory);
    if (code >= SUR_RSN_EV_GARBAGE && code <= SUR_RSN_ECC_DOUBLE)
      hit("cg_report.cp_code", $sformatf("codes[%02h]", code));
    if (!memory)
      return;
    finding = code == SUR_RSN_ECC_SINGLE ? "single" : (code == SUR_RSN_ECC_DOUBLE ? "double" : "");
    hit("cg_report.cp_finding", finding);
    hit("cg_report.cp_table", table_bin(table_id));
    cross_hit("cg_report.x_finding_table", finding, table_bin(table_id));
  endfunction

  function void take_cmd(bit [3:0] table_id, bit write, bit [4:0] status);
    cg_cmd.sample(table_id, write, status);
    hit("cg_cmd.cp_table", cmd_table_bin(table_id));
    hit("cg_cmd.cp_write", write ? "auto[1]" : "auto[0]");
    hit("cg_cmd.cp_status", status_bin(status));
    cross_hit("cg_cmd.x_table_write", cmd_table_bin(table_id), write ? "auto[1]" : "auto[0]");
  endfunction

  function void take_side(bit [7:0] msg, bit [7:0] side, bit accepted);
    string verdict_name;
    cg_side.sample(msg, side, accepted);
    verdict_name = accepted ? "accepted" : "rejected";
    hit("cg_side.cp_kind", kind_bin(msg));
    hit("cg_side.cp_side", side_bin(side));
    hit("cg_side.cp_verdict", verdict_name);
    hit("cg_side.x_kind_side_verdict", {kind_bin(msg), ".", side_bin(side), ".", verdict_name});
  endfunction

  function void take_gate(bit [7:0] side);
    cg_gate.sample(side);
    hit("cg_gate.cp_side", side_bin(side));
  endfunction

  function void take_locate(int outcome);
    cg_locate.sample(outcome);
    hit("cg_locate.cp_outcome", locate_bin(outcome));
  endfunction

  function void take_axil(bit write, bit [1:0] resp);
    string answer;
    cg_axil.sample(write, resp);
    answer = resp == 2'b00 ? "okay" : (resp == 2'b10 ? "slverr" : "");
    hit("cg_axil.cp_write", write ? "write" : "read");
    hit("cg_axil.cp_resp", answer);
    cross_hit("cg_axil.x_write_resp", write ? "write" : "read", answer);
  endfunction

  function void take_case(int kind);
    cg_case.sample(kind);
    hit("cg_case.cp_case", case_bin(kind));
  endfunction

  function void take_stall(int unit);
    cg_stall.sample(unit);
    hit("cg_stall.cp_unit", unit_bin(unit));
  endfunction

  // The simulator's count of covered bins of one point. Verilator refuses get_coverage() on a
  // cross, so there the figure stays -1.
  function void point_figure(string point, output int covered, output int total);
    covered = -1;
    total   = -1;
`ifndef VERILATOR
    case (point)
      "cg_verdict.cp_reason":     void'(cg_verdict.cp_reason.get_coverage(covered, total));
      "cg_verdict.cp_kind":       void'(cg_verdict.cp_kind.get_coverage(covered, total));
      "cg_verdict.cp_beats":      void'(cg_verdict.cp_beats.get_coverage(covered, total));
      "cg_verdict.cp_ctl_step":   void'(cg_verdict.cp_ctl_step.get_coverage(covered, total));
      "cg_wash.cp_policy":        void'(cg_wash.cp_policy.get_coverage(covered, total));
      "cg_wash.cp_outcome":       void'(cg_wash.cp_outcome.get_coverage(covered, total));
      "cg_wash.cp_side":          void'(cg_wash.cp_side.get_coverage(covered, total));
      "cg_wash.x_policy_outcome": void'(cg_wash.x_policy_outcome.get_coverage(covered, total));
      "cg_wash.x_outcome_side":   void'(cg_wash.x_outcome_side.get_coverage(covered, total));
      "cg_report.cp_code":        void'(cg_report.cp_code.get_coverage(covered, total));
      "cg_report.cp_finding":     void'(cg_report.cp_finding.get_coverage(covered, total));
      "cg_report.cp_table":       void'(cg_report.cp_table.get_coverage(covered, total));
      "cg_report.x_finding_table": void'(cg_report.x_finding_table.get_coverage(covered, total));
      "cg_cmd.cp_table":          void'(cg_cmd.cp_table.get_coverage(covered, total));
      "cg_cmd.cp_write":          void'(cg_cmd.cp_write.get_coverage(covered, total));
      "cg_cmd.cp_status":         void'(cg_cmd.cp_status.get_coverage(covered, total));
      "cg_cmd.x_table_write":     void'(cg_cmd.x_table_write.get_coverage(covered, total));
      "cg_side.cp_kind":          void'(cg_side.cp_kind.get_coverage(covered, total));
      "cg_side.cp_side":          void'(cg_side.cp_side.get_coverage(covered, total));
      "cg_side.cp_verdict":       void'(cg_side.cp_verdict.get_coverage(covered, total));
      "cg_side.x_kind_side_verdict": void'(cg_side.x_kind_side_verdict.get_coverage(covered, total));
      "cg_gate.cp_side":          void'(cg_gate.cp_side.get_coverage(covered, total));
      "cg_locate.cp_outcome":     void'(cg_locate.cp_outcome.get_coverage(covered, total));
      "cg_axil.cp_write":         void'(cg_axil.cp_write.get_coverage(covered, total));
      "cg_axil.cp_resp":          void'(cg_axil.cp_resp.get_coverage(covered, total));
      "cg_axil.x_write_resp":     void'(cg_axil.x_write_resp.get_coverage(covered, total));
      "cg_case.cp_case":          void'(cg_case.cp_case.get_coverage(covered, total));
      "cg_stall.cp_unit":         void'(cg_stall.cp_unit.get_coverage(covered, total));
      default: ;
    endcase
`endif
  endfunction

  // One line per bin with its hits, and per point the bins hit against the simulator's figure,
  // which is compared except under Verilator
  function int summary();
    string point;
    string points[$];
    int    point_bins[string];
    int    point_hit[string];
    int    mismatches;
    $display("---- cover points ----");
    foreach (bin_names[i]) begin
      int    dot = 0;
      int    dots = 0;
      string name = bin_names[i];
      for (int c = 0; c < name.len(); c++)
        if (name[c] == ".") begin
          dots++;
          if (dots == 2) begin
            dot = c;
            break;
          end
        end
      point = name.substr(0, dot - 1);
      if (!point_bins.exists(point)) begin
        points.push_back(point);
        point_bins[point] = 0;
        point_hit[point]  = 0;
      end
      point_bins[point]++;
      if (hits[name] > 0)
        point_hit[point]++;
      $display("cover %s %0d", name, hits[name]);
    end
    mismatches = 0;
    foreach (points[i]) begin
      int covered;
      int total;
      point_figure(points[i], covered, total);
      $display("cover point %s: %0d of %0d bins hit, simulator %0d of %0d", points[i], point_hit[points[i]],
               point_bins[points[i]], covered, total);
`ifndef VERILATOR
      if (covered != point_hit[points[i]] || total != point_bins[points[i]]) begin
        $error("cover point %s: the tally gives %0d of %0d bins, the covergroup %0d of %0d", points[i],
               point_hit[points[i]], point_bins[points[i]], covered, total);
        mismatches++;
      end
`endif
    end
    return mismatches;
  endfunction
endclass
