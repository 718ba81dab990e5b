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

  covergroup cg_verdict with function sample(bit [7:0] reason, bit [7:0] msg, int beats, int ctl_step);
    cp_reason: coverpoint reason {
      bins accepted    = {8'h00};
      bins sanitizer[] = {[8'h01:8'h0D]};
      bins later[]     = {[8'h10:8'h32]};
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
  // otherwise, so both count as crossed here.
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
    cg_axil    = new();
    cg_case    = new();
    cg_stall   = new();
    last_truncated_cycle = -10;
    replace_evt          = '1;
    replace_cycle        = -100;
    fill_op              = 32'hFFFF_FFFE;
    fill_cycle           = -100;
  endfunction

  // A verdict. Reasons up to TUSER_ERROR are the framing ones.
  function void verdict(sur_packet packet, bit [7:0] reason, int ctl_step, bit [1:0] policy, int unsigned evt,
                        bit [31:0] orig_token);
    bit [511:0] desc;
    bit [7:0]   msg;
    desc = {packet.beats[packet.beats.size() > 1 ? 1 : 0].data, packet.beats[0].data};
    msg  = desc[SUR_D_MSG +: 8];
    cg_verdict.sample(reason, msg, packet.beats.size(), ctl_step);
    if ((msg == SUR_MSG_NEW || msg == SUR_MSG_REPLACE) &&
        (reason == SUR_RSN_NONE || (reason >= SUR_RSN_WASH_SET_FULL && reason <= SUR_RSN_WASH_RETRY)))
      cg_wash.sample(policy, reason, desc[SUR_D_SIDE +: 8] == SUR_SIDE_SELL);

    if (reason == SUR_RSN_TRUNCATED)
      last_truncated_cycle = packet.last_cycle;
    else if (packet.first_cycle == last_truncated_cycle + 1 && packet.beats.size() == 2 &&
             reason != SUR_RSN_CRC && reason != SUR_RSN_TUSER_ERROR)
      cg_case.sample(0);

    if (msg == SUR_MSG_REPLACE && reason == SUR_RSN_NONE) begin
      replace_token = orig_token;
      replace_evt   = evt;
      replace_cycle = packet.last_cycle;
      if (fill_op + 1 == evt && fill_token == replace_token && near(fill_cycle, replace_cycle))
        cg_case.sample(1);
    end
  endfunction

  // An event operation as the model applies it, with its place in launch order
  function void event_op(bit [255:0] data, int unsigned op_index, longint cycle);
    if (data[SUR_E_TYPE +: 8] != SUR_EV_FILL)
      return;
    fill_token = data[SUR_E_TOKEN +: 32];
    fill_op    = op_index;
    fill_cycle = cycle;
    if (op_index == replace_evt && fill_token == replace_token && near(fill_cycle, replace_cycle))
      cg_case.sample(2);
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
    cg_report.sample(code, beat[SUR_R_DETAIL + 16 +: 4], code == SUR_RSN_ECC_SINGLE || code == SUR_RSN_ECC_DOUBLE);
  endfunction

  function void command(sur_cmd cmd);
    cg_cmd.sample(cmd.table_id, cmd.write, cmd.status_obs & 5'b11110);
  endfunction

  // A table write about to be applied by the model. An ACCOUNT write that moves an account with
  // working orders, or a LIMIT write below the exposure of an account that uses the limit, while
  // packets are in flight.
  function void table_write(sur_cmd cmd, sur_model model, bit in_flight);
    if (!cmd.write)
      return;
    if (cmd.table_id == SUR_TID_ACCOUNT) begin
      sur_exposure_t exposure = model.exposure_of(cmd.addr);
      bit [SUR_ACC_W-1:0] record = model.account_of(cmd.addr);
      if (exposure.working != 0 && record[SUR_ACC_GROUP +: 12] != cmd.data[SUR_ACC_GROUP +: 12])
        cg_case.sample(3);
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
        cg_case.sample(4);
      if (sell_below)
        cg_case.sample(5);
    end
  endfunction

  function void axil(bit write, bit [1:0] resp);
    cg_axil.sample(write, resp);
  endfunction

  // Design flags that the ports show only together, sampled each cycle they are up
  function void stalls(bit event_mark, bit [5:0] unit_stall);
    if (event_mark)
      cg_case.sample(6);
    for (int unit = 0; unit < 6; unit++)
      if (unit_stall[unit])
        cg_stall.sample(unit);
  endfunction
endclass
