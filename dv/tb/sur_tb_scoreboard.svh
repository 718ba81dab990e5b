// Scoreboard: matches every verdict, notice and table command against the model

class sur_notice_exp;
  bit [127:0] beat;
  bit [127:0] mask;
  int         packet_id;
  // memory-error reports carry STAMP as queued, at least the stamp of the finder
  bit         stamp_floor;
  // event alarms leave in the order of their events
  int         event_seq;

  function new();
    event_seq = -1;
  endfunction
endclass

// A gate cancel on egress and the egress transfer before it
class sur_gate_departure;
  longint cycle;
  longint previous;
endclass

class sur_scoreboard;
  localparam int SLACK = 2;

  sur_cfg   cfg;
  sur_model model;

  // observed traffic not yet matched
  sur_packet     packets[$];
  sur_egr_obs    egr_q[$];
  sur_egr_obs    gate_q[$];
  sur_rej_obs    rej_q[$];
  sur_rej_obs    notice_q[$];
  sur_evt_obs    events[$];

  // expectations not yet met
  sur_notice_exp notices_exp[$];
  sur_cancel_exp cancels_exp[$];

  // the first memory-error beat since reset, which ERR_INFO must have captured
  bit            memory_beat_seen;
  bit [127:0]    first_memory_beat;

  // forwarded orders by wash key, and the cycle each token left egress
  bit [31:0]         forwarded[bit [25:0]][$];
  longint            token_left[bit [31:0]];
  sur_gate_departure departures[$];
  longint            last_egr_any;
  longint            cancel_left[bit [31:0]];
  bit                gate_cycles[longint];

  // table commands in launch order, refused ones apart
  sur_cmd        cmds[$];
  sur_cmd        refused[$];
  int            cmd_applied;
  sur_regwr      regwrs[$];
  int            evt_applied;
  int            evt_ops_accepted;
  sur_evt_obs    half_event;
  longint        last_event_cycle;
  int            alarm_seq;
  int            alarm_matched;

  // per-cycle history, indexed from hist_base
  longint          hist_base;
  longint unsigned time_at[$];
  bit              egr_ready_hist[$];
  bit              rej_ready_hist[$];
  longint          now;

  // ingress packet in progress
  bit     partial_open;
  longint partial_first;

  // decision state
  int unsigned last_ctl;
  int unsigned last_evt;
  longint      last_egr_cycle;
  longint      last_rej_cycle;
  bit          egr_stalled;
  bit          rej_stalled;

  // figures for the summary
  int errors;
  int packets_seen;
  int decided;
  int accepted;
  int rejected;
  int reason_seen[256];
  int latency_min;
  int latency_max;
  int latency_count;
  longint ingress_stalls;
  longint ingress_beats;
  longint busy_max;
  int cmds_launched;
  int cmds_refused;
  int notices_matched;
  int cancels_matched;
  int gate_seen;
  int expectations_checked;

  sur_coverage cov;

  function new(sur_cfg cfg, sur_model model);
    cov        = new();
    this.cfg   = cfg;
    this.model = model;
    hist_base  = 0;
    errors     = 0;
    latency_min = 1 << 30;
    latency_max = -1;
    clear_state();
  endfunction

  function void clear_state();
    packets.delete();
    egr_q.delete();
    gate_q.delete();
    rej_q.delete();
    notice_q.delete();
    memory_beat_seen = 1'b0;
    events.delete();
    notices_exp.delete();
    cancels_exp.delete();
    forwarded.delete();
    token_left.delete();
    departures.delete();
    cancel_left.delete();
    gate_cycles.delete();
    last_egr_any = -1;
    cmds.delete();
    refused.delete();
    regwrs.delete();
    cmd_applied      = 0;
    evt_applied      = 0;
    evt_ops_accepted = 0;
    half_event       = null;
    last_event_cycle = -1000;
    alarm_seq        = 0;
    alarm_matched    = 0;
    partial_open     = 1'b0;
    last_ctl         = 0;
    last_evt         = 0;
    last_egr_cycle   = -1;
    last_rej_cycle   = -1;
    egr_stalled      = 1'b0;
    rej_stalled      = 1'b0;
  endfunction

  function void error(string text);
    errors++;
    if (errors <= cfg.max_errors)
      $error("[%0d] %s", now, text);
    if (errors == cfg.max_errors)
      $display("[%0d] further errors are counted but not shown", now);
  endfunction

  function void note(string text);
    if (cfg.verbose)
      $display("[%0d] %s", now, text);
  endfunction

  // history

  function void sample_cycle(longint cycle, longint unsigned time_ns, bit egr_ready, bit rej_ready);
    if (time_at.size() == 0)
      hist_base = cycle;
    now = cycle;
    time_at.push_back(time_ns);
    model.thr.sample_cycle(cycle, time_ns);
    egr_ready_hist.push_back(egr_ready);
    rej_ready_hist.push_back(rej_ready);
  endfunction

  function longint unsigned time_of(longint cycle);
    longint index = cycle - hist_base;
    if (index < 0 || index >= time_at.size()) begin
      error($sformatf("no time_ns recorded for cycle %0d", cycle));
      return 0;
    end
    return time_at[index];
  endfunction

  function bit ready_at(bit egress, longint cycle);
    longint index = cycle - hist_base;
    if (index < 0 || index >= egr_ready_hist.size())
      return 1'b0;
    return egress ? egr_ready_hist[index] : rej_ready_hist[index];
  endfunction

  // A cycle in which the sink was ready and no gate cancel took the egress transfer. A gate cancel
  // already on the port when a verdict fell due still leaves first.
  function bit verdict_slot(bit egress, longint cycle);
    return ready_at(egress, cycle) && !(egress && gate_cycles.exists(cycle));
  endfunction

  // A gate cancel that took the output register in a free cycle stays on the port until the sink
  // takes it, so the next verdict can only start after the last egress transfer of either kind.
  function longint last_transfer_before(bit egress, longint cycle);
    longint last;
    longint gate;
    last = egress ? last_egr_cycle : last_rej_cycle;
    gate = cycle;
    if (egress && gate_cycles.prev(gate) && gate > last)
      last = gate;
    return last;
  endfunction

  // inputs from the monitor and the agents

  function void packet_in(sur_packet packet);
    packet.id = packets_seen++;
    packets.push_back(packet);
    partial_open = 1'b0;
  endfunction

  function void partial_in(longint first_cycle);
    partial_open  = 1'b1;
    partial_first = first_cycle;
  endfunction

  function void egress_in(sur_egr_obs beat);
    if (beat.data[SUR_G_MSG +: 8] == SUR_EGR_GATE_CANCEL) begin
      sur_gate_departure departure = new();
      cov.gate_cancel(beat.data);
      departure.cycle    = beat.cycle;
      departure.previous = last_egr_any;
      departures.push_back(departure);
      gate_q.push_back(beat);
      gate_cycles[beat.cycle] = 1'b1;
      gate_seen++;
    end else begin
      egr_q.push_back(beat);
    end
    last_egr_any = beat.cycle;
  endfunction

  function void reject_in(sur_rej_obs beat);
    cov.report(beat.data);
    if (beat.data[SUR_R_KIND +: 8] == SUR_RJ_REJECT)
      rej_q.push_back(beat);
    else
      notice_q.push_back(beat);
    if (!memory_beat_seen && (beat.data[SUR_R_REASON +: 8] == SUR_RSN_ECC_SINGLE ||
                              beat.data[SUR_R_REASON +: 8] == SUR_RSN_ECC_DOUBLE)) begin
      memory_beat_seen  = 1'b1;
      first_memory_beat = beat.data;
    end
  endfunction

  // Event beats are framed by tlast like order packets. A frame of one beat that is not garbage
  // is one event, and a replace ack launches as two operations.
  function void event_in(sur_evt_obs beat);
    events.push_back(beat);
    last_event_cycle = beat.cycle;
    if (beat.last)
      evt_ops_accepted += frame_ops();
  endfunction

  function int frame_ops();
    int beats;
    bit error_seen;
    beats      = 0;
    error_seen = 1'b0;
    for (int i = events.size() - 1; i >= 0; i--) begin
      if (i != events.size() - 1 && events[i].last)
        break;
      beats++;
      error_seen |= events[i].error;
    end
    return model.event_ops(events[events.size() - 1].data,
                           beats != 1 || model.event_garbage(events[events.size() - 1].data, error_seen));
  endfunction

  function void cmd_issued(sur_cmd cmd);
    if (model.cmd_refused(cmd.table_id, cmd.write, cmd.addr)) begin
      cmd.index = -1;
      cmds_refused++;
      refused.push_back(cmd);
      model.tbl_status = 5'b10000;
    end else begin
      cmd.index = cmds.size();
      cmds_launched++;
      cmds.push_back(cmd);
    end
  endfunction

  function void cmd_finished(sur_cmd cmd);
    cov.command(cmd);
    if (cmd.index < 0) begin
      if (!cmd.status_obs[SUR_TBL_ST_BAD_CMD])
        error($sformatf("table %0d %s at 0x%04h: expected BAD_CMD, TBL_STATUS 0x%02h", cmd.table_id,
                        cmd.write ? "write" : "read", cmd.addr, cmd.status_obs));
      return;
    end
    if (cmd.applied)
      check_cmd(cmd);
  endfunction

  function void reg_written(sur_regwr wr);
    bit [15:0] offset;
    offset = {wr.addr[15:2], 2'b00};
    if (offset == SUR_REG_THR_INTERVAL && wr.strb == 4'hF)
      model.thr.interval_written(wr.data, wr.aw_cycle, wr.w_cycle, wr.b_cycle);
    if (offset == SUR_REG_CTRL || offset == SUR_REG_SESSION_KILL ||
        (offset >= SUR_REG_STALE_NS_LO && offset <= SUR_REG_THR_ACCT) ||
        (offset >= SUR_REG_SEQ_EXPECT && offset < SUR_REG_SEQ_EXPECT + 64))
      regwrs.push_back(wr);
    else
      model.reg_write(wr.addr, wr.data, wr.strb);
  endfunction

  // stamps

  function int unsigned unwrap(int unsigned last, bit [15:0] value);
    return last + 32'(16'(value - last[15:0]));
  endfunction

  // Brings the model up to (ctl, evt) before the packet that carries that stamp.
  function void bring_model_to(int unsigned ctl, int unsigned evt, sur_packet packet, longint verdict_cycle,
                               longint unsigned launch_ns);
    model.next_packet_launch = packet.last_cycle + SUR_LAUNCH_CYCLE;
    while (cmd_applied < ctl) begin
      sur_cmd cmd;
      if (cmd_applied >= cmds.size()) begin
        error($sformatf("packet %0d has stamp control %0d but only %0d table commands were issued",
                        packet.id, ctl, cmds.size()));
        break;
      end
      cmd = cmds[cmd_applied];
      if (cmd.aw_cycle > verdict_cycle && cmd.w_cycle > verdict_cycle)
        error($sformatf("packet %0d (verdict at %0d) counts table command %0d written at %0d", packet.id,
                        verdict_cycle, cmd.index, cmd.w_cycle));
      apply_one_cmd(cmd, launch_ns, evt, 1'b1);
    end
    model.next_packet_launch = -1;
    if (cmd_applied < cmds.size() && cmds[cmd_applied].busy_clear_cycle >= 0 &&
        cmds[cmd_applied].busy_clear_cycle < packet.first_cycle)
      error($sformatf("packet %0d (first beat at %0d) does not count table command %0d, whose BUSY cleared by %0d",
                      packet.id, packet.first_cycle, cmd_applied, cmds[cmd_applied].busy_clear_cycle));
    apply_events(evt, packet, launch_ns);
  endfunction

  function void apply_one_cmd(sur_cmd cmd, longint unsigned launch_hi, int unsigned evt_limit = 32'hFFFF_FFFF,
                              bit in_flight = 1'b0);
    longint accepted_cycle;
    accepted_cycle = cmd.aw_cycle > cmd.w_cycle ? cmd.aw_cycle : cmd.w_cycle;
    // A queued event launches ahead of a pending table command, so events taken a few cycles
    // before the TBL_CMD write come first. Closer ones are free and stay where the stamps put them.
    while (evt_applied < evt_limit &&
           (half_event != null || (events.size() > 0 && events[0].cycle + 4 <= accepted_cycle && frame_complete())))
      apply_event(launch_hi);
    if (cmd.table_id == SUR_TID_SYMBOL && cmd.write) begin
      cmd.ref_lo = time_of(accepted_cycle + 1);
      cmd.ref_hi = launch_hi;
    end
    cov.table_write(cmd, model, in_flight);
    model.apply_cmd(cmd);
    cov.table_applied(cmd);
    cmd_applied++;
    foreach (cmd.alarms[i]) begin
      sur_notice_exp expect_alarm = new();
      expect_alarm.beat = cmd.alarms[i];
      expect_alarm.mask = '1;
      expect_alarm.mask[SUR_R_STAMP +: 32] = '0;
      // the event half of a command's stamp is not resolved between two packets
      expect_alarm.beat[SUR_R_STAMP +: 16] = '0;
      expect_alarm.stamp_floor = 1'b1;
      expect_alarm.packet_id   = -1;
      notices_exp.push_back(expect_alarm);
    end
    if (cmd.done)
      check_cmd(cmd);
  endfunction

  // Events before a packet: the stamp says how many operations launched ahead of it.
  function void apply_events(int unsigned evt, sur_packet packet, longint unsigned launch_ns);
    int frames_before;
    if (evt < evt_applied)
      error($sformatf("packet %0d counts %0d event operations, but the model had already applied %0d when the gate was quiet",
                      packet.id, evt, evt_applied));
    while (evt_applied < evt) begin
      if (events.size() == 0 && half_event == null) begin
        error($sformatf("packet %0d counts %0d event operations but only %0d were sent", packet.id, evt,
                        evt_applied));
        break;
      end
      if (half_event == null && events[0].cycle > packet.last_cycle)
        error($sformatf("packet %0d counts an event beat accepted at %0d, after its last beat", packet.id,
                        events[0].cycle));
      apply_event(launch_ns);
    end
    frames_before = 0;
    foreach (events[i])
      if (events[i].last && events[i].cycle < packet.last_cycle)
        frames_before++;
    if (frames_before > SUR_EVT_MARK)
      error($sformatf("packet %0d leaves out %0d event beats accepted before its last beat", packet.id,
                      frames_before));
  endfunction

  // Applies the next event operation: the second half of a replace answer, or the first operation
  // of the oldest frame (the beats up to tlast)
  function void apply_event(longint unsigned launch_hi);
    sur_evt_obs first;
    bit         error_seen;
    int         beats;
    bit [31:0]  stamp;
    stamp = {16'(model.ctl_count), 16'(evt_applied)};
    if (half_event != null) begin
      model.event_cycle = half_event.cycle;
      model.process_event_op(half_event.data, 1'b0, 2, stamp, time_of(half_event.cycle + 1), launch_hi);
      evt_applied++;
      expect_event_beats(stamp, half_event.data, 2);
      half_event = null;
      return;
    end
    first      = events[0];
    error_seen = 1'b0;
    beats      = 0;
    while (events.size() > 0) begin
      sur_evt_obs beat = events.pop_front();
      beats++;
      error_seen |= beat.error;
      if (beat.last) begin
        bit garbage = beats != 1 || model.event_garbage(first.data, error_seen);
        model.event_cycle = beat.cycle;
        if (!garbage)
          cov.event_ahead(first.data, model);
        model.process_event_op(first.data, garbage, 1, stamp, time_of(beat.cycle + 1), launch_hi);
        if (!garbage)
          cov.event_op(first.data, evt_applied, beat.cycle, model);
        evt_applied++;
        if (model.event_ops(first.data, garbage) == 2)
          half_event = beat;
        expect_event_beats(stamp, first.data, 1);
        break;
      end
    end
  endfunction

  // Alarms and memory-error reports of one event operation
  function void expect_event_beats(bit [31:0] stamp, bit [255:0] data = '0, int op = 1);
    if (cfg.verbose)
      note($sformatf("event operation %0d: %s op %0d, token 0x%08h, token 2 0x%08h, leaves %0d, fill %0d, %0d beats raised",
                     stamp[15:0], sur_event_name(data[SUR_E_TYPE +: 8]), op, data[SUR_E_TOKEN +: 32],
                     data[SUR_E_TOKEN2 +: 32], data[SUR_E_LEAVES +: 32], data[SUR_E_FILL_QTY +: 32],
                     model.event_beats.size()));
    while (model.event_beats.size() > 0) begin
      sur_notice_exp expect_beat = new();
      bit [7:0]      code;
      expect_beat.beat      = model.event_beats.pop_front();
      expect_beat.mask      = '1;
      expect_beat.packet_id = -1;
      code = expect_beat.beat[SUR_R_REASON +: 8];
      if (code >= SUR_RSN_EV_GARBAGE && code <= SUR_RSN_EV_OVERFILL) begin
        // the control half of an event's stamp is not resolved between two packets
        expect_beat.mask[SUR_R_STAMP + 16 +: 16] = '0;
        expect_beat.event_seq = alarm_seq++;
      end else begin
        expect_beat.mask[SUR_R_STAMP +: 32] = '0;
        expect_beat.stamp_floor = 1'b1;
      end
      notices_exp.push_back(expect_beat);
    end
  endfunction

  // The oldest event frame has its tlast beat
  function bit frame_complete();
    foreach (events[i])
      if (events[i].last)
        return 1'b1;
    return 1'b0;
  endfunction

  // Commands whose place in launch order is settled by the packets already decided
  function void apply_ready_cmds();
    while (cmd_applied < cmds.size()) begin
      sur_cmd cmd = cmds[cmd_applied];
      if (cmd.busy_clear_cycle < 0)
        break;
      if (packets.size() > 0 && packets[0].first_cycle <= cmd.busy_clear_cycle)
        break;
      if (partial_open && partial_first <= cmd.busy_clear_cycle)
        break;
      apply_one_cmd(cmd, time_of(cmd.busy_clear_cycle));
    end
  endfunction

  function void check_cmd(sur_cmd cmd);
    bit [4:0]   status_mask;
    bit [511:0] got;
    bit [511:0] want;
    bit [511:0] mask;
    if (cmd.checked)
      return;
    cmd.checked = 1'b1;
    // NOT_FOUND comes from the stored data, which a double-bit error leaves undefined
    status_mask = cmd.status_exp[SUR_TBL_ST_DOUBLE] ? 5'b10110 : 5'b11110;
    if ((cmd.status_obs & status_mask) != (cmd.status_exp & status_mask))
      error($sformatf("table %0d %s at 0x%04h: TBL_STATUS 0x%02h, model 0x%02h", cmd.table_id,
                      cmd.write ? "write" : "read", cmd.addr, cmd.status_obs, cmd.status_exp));
    if (cmd.write || !cmd.read_seen)
      return;
    mask = cmd.read_mask;
    for (int w = cmd.words; w < 16; w++)
      mask[32 * w +: 32] = '0;
    got  = cmd.read_obs & mask;
    want = cmd.read_exp & mask;
    if (got != want)
      error($sformatf("table %0d read at 0x%04h (symbol word 0x%04h):\n  got   %h\n  model %h\n  diff  %h",
                      cmd.table_id, cmd.addr, cmd.data[15:0], got, want, got ^ want));
    if (cmd.table_id == SUR_TID_SYMBOL && cmd.words > 4 && (cmd.status_exp & 5'b00010) == 0) begin
      longint unsigned seen = cmd.read_obs[SUR_SYM_REF_TIME +: 64];
      if (seen < cmd.ref_lo || seen > cmd.ref_hi)
        error($sformatf("symbol %0d reference time %0d outside %0d to %0d", cmd.addr, seen, cmd.ref_lo,
                        cmd.ref_hi));
      else if (model.sym_ref_lo.exists(cmd.addr) && model.sym_ref_lo[cmd.addr] == cmd.ref_lo &&
               model.sym_ref_hi[cmd.addr] == cmd.ref_hi) begin
        model.sym_ref_lo[cmd.addr] = seen;
        model.sym_ref_hi[cmd.addr] = seen;
      end
    end
  endfunction

  // Register writes that act on packets
  function void apply_regwrs(sur_packet packet, longint verdict_cycle);
    while (regwrs.size() > 0 && regwrs[0].b_cycle < packet.first_cycle) begin
      sur_regwr wr = regwrs.pop_front();
      model.reg_write(wr.addr, wr.data, wr.strb);
    end
    if (regwrs.size() > 0 && regwrs[0].aw_cycle <= verdict_cycle)
      error($sformatf("register 0x%04h written at %0d to %0d while packet %0d was in flight (%0d to %0d): the outcome is free",
                      regwrs[0].addr, regwrs[0].aw_cycle, regwrs[0].b_cycle, packet.id, packet.first_cycle,
                      verdict_cycle));
  endfunction

  // Register writes take effect for every later packet once no packet is in flight.
  function void settle_regs();
    if (packets.size() != 0 || partial_open)
      return;
    while (regwrs.size() > 0) begin
      sur_regwr wr = regwrs.pop_front();
      model.reg_write(wr.addr, wr.data, wr.strb);
    end
  endfunction

  // verdict matching

  // Is the verdict of the packet surely not on this stream by now?
  function bit stream_passed(bit egress, sur_packet packet);
    longint start;
    longint last;
    last  = last_transfer_before(egress, now + 1);
    start = packet.last_cycle + SUR_VERDICT_CYCLE;
    if (last + 1 > start)
      start = last + 1;
    for (longint cycle = start; cycle <= now - SLACK; cycle++)
      if (verdict_slot(egress, cycle))
        return 1'b1;
    return 1'b0;
  endfunction

  function bit decide_next(bit force_all);
    sur_packet  packet;
    bit         have_egr;
    bit         have_rej;
    bit         all_in;
    bit         use_egr;
    bit         by_model;
    bit [31:0]  stamp;
    int unsigned ctl;
    int unsigned evt;
    longint      verdict_cycle;
    longint unsigned launch_ns;
    int          observed;
    sur_verdict  verdict;
    bit [11:0]   group;

    if (packets.size() == 0)
      return 1'b0;
    packet   = packets[0];
    have_egr = egr_q.size() > 0;
    have_rej = rej_q.size() > 0;
    all_in   = force_all || (egr_q.size() + rej_q.size() >= packets.size());
    by_model = 1'b0;
    use_egr  = 1'b0;

    if (have_egr && have_rej) begin
      int unsigned egr_ctl = unwrap(last_ctl, egr_q[0].stamp[31:16]);
      int unsigned egr_evt = unwrap(last_evt, egr_q[0].stamp[15:0]);
      int unsigned rej_ctl = unwrap(last_ctl, rej_q[0].data[SUR_R_STAMP + 16 +: 16]);
      int unsigned rej_evt = unwrap(last_evt, rej_q[0].data[SUR_R_STAMP +: 16]);
      bit egr_possible = !(rej_ctl < egr_ctl || rej_evt < egr_evt);
      bit rej_possible = !(egr_ctl < rej_ctl || egr_evt < rej_evt);
      if (egr_possible && !rej_possible)
        use_egr = 1'b1;
      else if (rej_possible && !egr_possible)
        use_egr = 1'b0;
      else if (egr_possible && rej_possible) begin
        // equal stamps: the packet's own fields pick the head, and the model only when both fit
        bit [255:0] first = packet.beats[0].data;
        bit egr_fits = egr_q[0].dest == packet.beats[0].user[3:0] &&
                       egr_q[0].data[SUR_G_CLORDID_LO +: 32] == first[SUR_D_CLORDID +: 32] &&
                       egr_q[0].data[SUR_G_MSG +: 8] == first[SUR_D_MSG +: 8];
        bit rej_fits = rej_q[0].data[SUR_R_CLORDID +: 64] == first[SUR_D_CLORDID +: 64] &&
                       rej_q[0].data[SUR_R_SESSION +: 8] == {4'd0, packet.beats[0].user[3:0]} &&
                       rej_q[0].data[SUR_R_MSG +: 8] == first[SUR_D_MSG +: 8];
        if (egr_fits && !rej_fits)
          use_egr = 1'b1;
        else if (rej_fits && !egr_fits)
          use_egr = 1'b0;
        else
          by_model = 1'b1;
      end
      else begin
        error($sformatf("stamps at the heads of egress (0x%08h) and rejects (0x%08h) cannot both follow launch order",
                        egr_q[0].stamp, rej_q[0].data[SUR_R_STAMP +: 32]));
        use_egr = egr_q[0].cycle <= rej_q[0].cycle;
      end
    end else if (have_egr) begin
      if (!all_in && !stream_passed(1'b0, packet))
        return 1'b0;
      use_egr = 1'b1;
    end else if (have_rej) begin
      if (!all_in && !stream_passed(1'b1, packet))
        return 1'b0;
      use_egr = 1'b0;
    end else begin
      return 1'b0;
    end

    if (use_egr || by_model) begin
      stamp         = egr_q[0].stamp;
      verdict_cycle = egr_q[0].cycle;
    end else begin
      stamp         = rej_q[0].data[SUR_R_STAMP +: 32];
      verdict_cycle = rej_q[0].cycle;
    end
    observed = have_rej ? int'(rej_q[0].data[SUR_R_REASON +: 8]) : 0;
    if (use_egr && !by_model)
      observed = 0;

    ctl = unwrap(last_ctl, stamp[31:16]);
    evt = unwrap(last_evt, stamp[15:0]);
    launch_ns = time_of(packet.last_cycle + SUR_LAUNCH_CYCLE);
    bring_model_to(ctl, evt, packet, verdict_cycle, launch_ns);
    apply_regwrs(packet, verdict_cycle);
    group   = model.account_of(packet.beats[0].data[SUR_D_ACCOUNT +: 16])[SUR_ACC_GROUP +: 12];
    verdict = model.process_packet(packet, stamp, launch_ns, observed, packet.last_cycle + SUR_VERDICT_CYCLE);
    if (by_model)
      use_egr = verdict.accept;
    cov.verdict(packet, verdict.reason, int'(ctl - last_ctl), model.group_of(group)[SUR_GRP_POLICY +: 2], evt,
                verdict.egr[SUR_G_ORIG_TOKEN +: 32], model, group);
    last_ctl = ctl;
    last_evt = evt;

    void'(packets.pop_front());
    decided++;
    reason_seen[verdict.reason]++;
    if (packet.stim != null && packet.stim.expect_reason >= 0) begin
      expectations_checked++;
      if (verdict.reason != packet.stim.expect_reason)
        error($sformatf("packet %0d (%s): the test expects %s, the model gives %s", packet.id, packet.stim.note,
                        sur_reason_name(packet.stim.expect_reason), sur_reason_name(verdict.reason)));
    end

    if (use_egr) begin
      sur_egr_obs beat = egr_q.pop_front();
      check_latency(1'b1, packet, beat.cycle);
      last_egr_cycle = beat.cycle;
      accepted++;
      if (!verdict.accept)
        error($sformatf("packet %0d %s forwarded on egress at %0d; the model rejects it with %s",
                        packet.id, describe(packet), beat.cycle, sur_reason_name(verdict.reason)));
      else begin
        if (beat.data != verdict.egr || beat.dest != verdict.dest)
          error($sformatf("packet %0d %s egress beat:\n  got   dest %0d %h\n  model dest %0d %h", packet.id,
                          describe(packet), beat.dest, beat.data, verdict.dest, verdict.egr));
        else
          note($sformatf("packet %0d accepted, token 0x%08h", packet.id, beat.data[SUR_G_TOKEN +: 32]));
      end
      check_gate_order(packet, beat.cycle);
      if (beat.data[SUR_G_MSG +: 8] == SUR_EGR_NEW || beat.data[SUR_G_MSG +: 8] == SUR_EGR_REPLACE) begin
        check_no_cross(packet, beat, group);
        token_left[beat.data[SUR_G_TOKEN +: 32]] = beat.cycle;
      end
    end else begin
      sur_rej_obs beat = rej_q.pop_front();
      check_latency(1'b0, packet, beat.cycle);
      last_rej_cycle = beat.cycle;
      rejected++;
      if (verdict.accept)
        error($sformatf("packet %0d %s rejected with %s at %0d; the model accepts it", packet.id,
                        describe(packet), sur_reason_name(beat.data[SUR_R_REASON +: 8]), beat.cycle));
      else if (beat.data != verdict.rej)
        error($sformatf("packet %0d %s reject beat:\n  got   %s %h\n  model %s %h", packet.id, describe(packet),
                        sur_reason_name(beat.data[SUR_R_REASON +: 8]), beat.data,
                        sur_reason_name(verdict.reason), verdict.rej));
      else
        note($sformatf("packet %0d rejected with %s", packet.id, sur_reason_name(verdict.reason)));
    end

    foreach (verdict.notices[i]) begin
      sur_notice_exp expect_notice = new();
      expect_notice.beat        = verdict.notices[i];
      expect_notice.mask        = '1;
      expect_notice.mask[SUR_R_STAMP +: 32] = '0;
      expect_notice.stamp_floor = 1'b1;
      expect_notice.packet_id   = packet.id;
      notices_exp.push_back(expect_notice);
    end
    foreach (verdict.cancels[i])
      cancels_exp.push_back(verdict.cancels[i]);
    return 1'b1;
  endfunction

  // No forwarded order crosses a live order of its group at its launch. The live orders come from
  // the forwarded tokens and the model's records, apart from the wash store.
  function void check_no_cross(sur_packet packet, sur_egr_obs beat, bit [11:0] group);
    bit [25:0]        key;
    bit [31:0]        token;
    bit               sell;
    bit               market;
    bit signed [63:0] price;
    bit [31:0]        kept[$];
    bit [31:0]        seen[$];
    key    = model.wash_key(group, beat.data[SUR_G_SYMBOL +: 16]);
    token  = beat.data[SUR_G_TOKEN +: 32];
    sell   = beat.data[SUR_G_SIDE +: 8] == SUR_SIDE_SELL || beat.data[SUR_G_SIDE +: 8] == SUR_SIDE_SHORT;
    market = beat.data[SUR_G_ORD_TYPE +: 8] == SUR_ORD_MARKET;
    price  = beat.data[SUR_G_PRICE +: 64];
    if (forwarded.exists(key))
      seen = forwarded[key];
    foreach (seen[i]) begin
      bit [31:0]    other = seen[i];
      int           handle = other[14:0];
      sur_order_rec rec;
      bit           crosses;
      if (!model.ord.exists(handle) || model.ord[handle].state == SUR_ST_FREE || model.token_of(handle) != other)
        continue;
      kept.push_back(other);
      if (other == token)
        continue;
      rec = model.ord[handle];
      if (rec.sell == sell)
        continue;
      if (market || rec.market)
        crosses = 1'b1;
      else if (sell)
        crosses = $signed(rec.price) >= price;
      else
        crosses = $signed(rec.price) <= price;
      if (crosses)
        error($sformatf("packet %0d %s forwarded at %0d crosses the live order 0x%08h of group %0d (%s at %0d)",
                        packet.id, describe(packet), beat.cycle, other, group, rec.sell ? "sell" : "buy",
                        rec.market ? 0 : $signed(rec.price)));
    end
    kept.push_back(token);
    forwarded[key] = kept;
  endfunction

  // A gate cancel never takes an egress cycle from a verdict that was already due when the
  // cancel's turn came, that is after the egress transfer before it.
  function void check_gate_order(sur_packet packet, longint verdict_cycle);
    longint due;
    due = packet.last_cycle + SUR_VERDICT_CYCLE;
    while (departures.size() > 0 && departures[0].cycle < verdict_cycle) begin
      if (due + SLACK < departures[0].previous)
        error($sformatf("gate cancel at %0d left ahead of packet %0d %s, whose verdict was due at %0d and left at %0d",
                        departures[0].cycle, packet.id, describe(packet), due, verdict_cycle));
      void'(departures.pop_front());
    end
  endfunction

  function string describe(sur_packet packet);
    bit [255:0] beat = packet.beats[0].data;
    return $sformatf("(session %0d, %0d beats, msg %0d, account %0d, symbol %0d, id 0x%0h%s%s)",
                     packet.beats[0].user[3:0], packet.beats.size(), beat[7:0], beat[SUR_D_ACCOUNT +: 16],
                     beat[SUR_D_SYMBOL +: 16], beat[SUR_D_CLORDID +: 64],
                     packet.stim != null && packet.stim.note != "" ? ", " : "",
                     packet.stim != null ? packet.stim.note : "");
  endfunction

  function void check_latency(bit egress, sur_packet packet, longint cycle);
    int     latency;
    longint earliest;
    longint expected;
    bit     stalled;
    latency  = int'(cycle - packet.last_cycle);
    stalled  = egress ? egr_stalled : rej_stalled;
    if (latency < latency_min)
      latency_min = latency;
    if (latency > latency_max)
      latency_max = latency;
    latency_count++;
    if (!stalled) begin
      if (latency != SUR_VERDICT_CYCLE)
        error($sformatf("packet %0d verdict %0d cycles after its last beat on %s, expected %0d", packet.id,
                        latency, egress ? "egress" : "rejects", SUR_VERDICT_CYCLE));
      return;
    end
    earliest = packet.last_cycle + SUR_VERDICT_CYCLE;
    expected = last_transfer_before(egress, cycle) + 1;
    if (expected < earliest)
      expected = earliest;
    while (expected < cycle && !verdict_slot(egress, expected))
      expected++;
    if (cycle < earliest || cycle > expected + SLACK)
      error($sformatf("packet %0d verdict on %s at %0d, last beat at %0d; with the sink's ready it was due at %0d",
                      packet.id, egress ? "egress" : "rejects", cycle, packet.last_cycle, expected));
  endfunction

  // Each half of the stamp at or above the floor, modulo 2^16
  function bit stamp_at_least(bit [31:0] stamp, bit [31:0] floor);
    bit [15:0] ctl_ahead = stamp[31:16] - floor[31:16];
    bit [15:0] evt_ahead = stamp[15:0] - floor[15:0];
    return !ctl_ahead[15] && !evt_ahead[15];
  endfunction

  // A memory-error beat that no operation raises, such as a scrub finding. It may leave at any
  // time, so it is matched without its stamp.
  function void expect_memory_beat(bit [127:0] beat);
    sur_notice_exp expect_beat = new();
    expect_beat.beat      = beat;
    expect_beat.mask      = '1;
    expect_beat.mask[SUR_R_STAMP +: 32] = '0;
    expect_beat.packet_id = -1;
    notices_exp.push_back(expect_beat);
  endfunction

  // Takes the unmatched beats equal to beat apart from the stamp, and returns how many there were
  function int take_memory_beats(bit [127:0] beat);
    bit [127:0] mask;
    int         taken;
    mask  = '1;
    mask[SUR_R_STAMP +: 32] = '0;
    taken = 0;
    for (int i = notice_q.size() - 1; i >= 0; i--)
      if (((notice_q[i].data ^ beat) & mask) == '0) begin
        notice_q.delete(i);
        notices_matched++;
        taken++;
      end
    return taken;
  endfunction

  // Memory-error beats seen and not yet matched
  function int unmatched_memory_beats();
    int count = 0;
    foreach (notice_q[i])
      if (notice_q[i].data[SUR_R_REASON +: 8] == SUR_RSN_ECC_SINGLE ||
          notice_q[i].data[SUR_R_REASON +: 8] == SUR_RSN_ECC_DOUBLE)
        count++;
    return count;
  endfunction

  // alarms, notices and gate cancels, in any order within an operation
  function void match_notices();
    for (int i = 0; i < notice_q.size(); i++) begin
      int found = -1;
      foreach (notices_exp[j])
        if (((notice_q[i].data ^ notices_exp[j].beat) & notices_exp[j].mask) == '0) begin
          found = j;
          break;
        end
      if (found >= 0) begin
        if (notices_exp[found].stamp_floor && !stamp_at_least(notice_q[i].data[SUR_R_STAMP +: 32],
                                                              notices_exp[found].beat[SUR_R_STAMP +: 32]))
          error($sformatf("%s stamp 0x%08h is below 0x%08h, the stamp of the operation that found it: %h",
                          sur_reason_name(notice_q[i].data[SUR_R_REASON +: 8]), notice_q[i].data[SUR_R_STAMP +: 32],
                          notices_exp[found].beat[SUR_R_STAMP +: 32], notice_q[i].data));
        if (notices_exp[found].event_seq >= 0) begin
          if (notices_exp[found].event_seq != alarm_matched)
            error($sformatf("%s alarm %h came where the alarm of an earlier event was due (event alarm %0d of the model, %0d expected next)",
                            sur_reason_name(notice_q[i].data[SUR_R_REASON +: 8]), notice_q[i].data,
                            notices_exp[found].event_seq, alarm_matched));
          alarm_matched = notices_exp[found].event_seq + 1;
        end
        notices_exp.delete(found);
        notice_q.delete(i);
        notices_matched++;
        i--;
      end
    end
  endfunction

  function void match_cancels();
    while (gate_q.size() > 0 && cancels_exp.size() > 0) begin
      int found = -1;
      for (int j = 0; j < cancels_exp.size() && cancels_exp[j].packet_id == cancels_exp[0].packet_id; j++)
        if (gate_q[0].data == cancels_exp[j].data && gate_q[0].dest == cancels_exp[j].dest &&
            gate_q[0].stamp == cancels_exp[j].stamp) begin
          found = j;
          break;
        end
      if (found < 0) begin
        string        expected = "";
        bit [31:0]    token    = gate_q[0].data[SUR_G_TOKEN +: 32];
        int           handle   = token[14:0];
        for (int j = 0; j < cancels_exp.size() && cancels_exp[j].packet_id == cancels_exp[0].packet_id; j++)
          expected = {expected, $sformatf(" 0x%08h/%0d", cancels_exp[j].data[SUR_G_TOKEN +: 32], cancels_exp[j].dest)};
        error($sformatf("gate cancel %h to session %0d does not match the cancels of packet %0d (model: token/session%s); model record of handle %0d: %s",
                        gate_q[0].data, gate_q[0].dest, cancels_exp[0].packet_id, expected, handle,
                        model.ord.exists(handle) ? $sformatf("state %0d, token 0x%08h, leaves %0d", model.ord[handle].state,
                                                             model.token_of(handle), model.ord[handle].leaves) : "none"));
        void'(gate_q.pop_front());
        continue;
      end
      if (gate_q[0].cycle < cancels_exp[found].earliest)
        error($sformatf("gate cancel at %0d leaves before c24 (%0d) of the order that caused it", gate_q[0].cycle,
                        cancels_exp[found].earliest));
      if (!token_left.exists(gate_q[0].data[SUR_G_TOKEN +: 32]) ||
          token_left[gate_q[0].data[SUR_G_TOKEN +: 32]] >= gate_q[0].cycle)
        error($sformatf("gate cancel of 0x%08h at %0d leaves before the order it cancels", gate_q[0].data[SUR_G_TOKEN +: 32],
                        gate_q[0].cycle));
      cancels_exp.delete(found);
      cancel_left[gate_q[0].data[SUR_G_TOKEN +: 32]] = gate_q[0].cycle;
      void'(gate_q.pop_front());
      cancels_matched++;
    end
  endfunction

  // called once per cycle by the monitor
  function void step();
    while (decide_next(1'b0))
      ;
    apply_ready_cmds();
    match_notices();
    match_cancels();
    if (packets.size() == 0 && (egr_q.size() > 0 || rej_q.size() > 0)) begin
      error($sformatf("%0d egress and %0d reject verdict beats with no packet behind them", egr_q.size(),
                      rej_q.size()));
      egr_q.delete();
      rej_q.delete();
    end
  endfunction

  // Settles everything once the traffic has stopped
  function void drain();
    while (decide_next(1'b1))
      ;
    apply_ready_cmds();
    while (cmd_applied < cmds.size() && cmds[cmd_applied].busy_clear_cycle >= 0)
      apply_one_cmd(cmds[cmd_applied], time_of(cmds[cmd_applied].busy_clear_cycle));
    while (regwrs.size() > 0) begin
      sur_regwr wr = regwrs.pop_front();
      model.reg_write(wr.addr, wr.data, wr.strb);
    end
    while (events.size() > 0 || half_event != null)
      apply_event(time_of(now));
    match_notices();
    match_cancels();
  endfunction

  function int pending_verdicts();
    return packets.size();
  endfunction

  // A reset drops every packet whose verdict had not left.
  function void on_reset(longint reset_cycle);
    while (packets.size() > 0 && packets[0].last_cycle + SUR_VERDICT_CYCLE < reset_cycle &&
           (egr_q.size() > 0 || rej_q.size() > 0))
      void'(decide_next(1'b1));
    foreach (packets[i])
      if (packets[i].last_cycle + SUR_VERDICT_CYCLE < reset_cycle && !egr_stalled && !rej_stalled)
        error($sformatf("packet %0d had no verdict before the reset at %0d", packets[i].id, reset_cycle));
    if (egr_q.size() > 0 || rej_q.size() > 0)
      error($sformatf("%0d verdicts left over at the reset", egr_q.size() + rej_q.size()));
    apply_ready_cmds();
    foreach (cmds[i])
      if (!cmds[i].applied && cmds[i].busy_clear_cycle >= 0)
        apply_one_cmd(cmds[i], time_of(cmds[i].busy_clear_cycle));
    match_notices();
    note($sformatf("reset at %0d drops %0d packets, %0d notices and %0d cancels", reset_cycle, packets.size(),
                   notices_exp.size(), cancels_exp.size()));
    clear_state();
    model.reset();
  endfunction

  // End of run: everything seen must have been expected and the reverse
  function void final_check();
    drain();
    if (packets.size() > 0)
      error($sformatf("%0d packets never got a verdict, the first is %0d %s", packets.size(), packets[0].id,
                      describe(packets[0])));
    if (notice_q.size() > 0 || notices_exp.size() > 0)
      error($sformatf("%0d alarms and notices came unexpected, %0d expected ones never came%s", notice_q.size(),
                      notices_exp.size(), rej_stalled && notice_q.size() == 0 ?
                      " (the reject stream was held, and the model does not predict notice queue drops)" : ""));
    foreach (notice_q[i])
      if (i < 5 || cfg.verbose)
        error($sformatf("unexpected %s %s on the reject stream: %h",
                        notice_q[i].data[7:0] == SUR_RJ_ALARM ? "alarm" : "notice",
                        sur_reason_name(notice_q[i].data[SUR_R_REASON +: 8]), notice_q[i].data));
    foreach (notices_exp[i])
      if (i < 5 || cfg.verbose)
        error($sformatf("expected %s %s never came: %h", notices_exp[i].beat[7:0] == SUR_RJ_ALARM ? "alarm" : "notice",
                        sur_reason_name(notices_exp[i].beat[SUR_R_REASON +: 8]), notices_exp[i].beat));
    if (gate_q.size() > 0)
      error($sformatf("%0d gate cancels that no order caused", gate_q.size()));
    if (cancels_exp.size() > 0)
      error($sformatf("%0d gate cancels expected and never sent", cancels_exp.size()));
    foreach (cmds[i])
      if (!cmds[i].applied)
        error($sformatf("table command %0d never completed", i));
    error_count_from_model();
  endfunction

  function void error_count_from_model();
    if (model.error_count > 0) begin
      errors += model.error_count;
      model.error_count = 0;
    end
  endfunction

  function void summary();
    $display("---- scoreboard summary ----");
    $display("packets %0d, verdicts %0d, accepted %0d, rejected %0d", packets_seen, decided, accepted, rejected);
    for (int r = 0; r < 256; r++)
      if (reason_seen[r] > 0)
        $display("  %s %0d", sur_reason_name(r), reason_seen[r]);
    if (latency_count > 0)
      $display("verdict latency after the last beat: min %0d, max %0d cycles over %0d verdicts", latency_min,
               latency_max, latency_count);
    $display("table commands %0d launched, %0d refused; notices matched %0d, gate cancels matched %0d",
             cmds_launched, cmds_refused, notices_matched, cancels_matched);
    $display("test expectations checked %0d", expectations_checked);
    errors += cov.summary();
    $display("errors %0d", errors);
  endfunction
endclass
