// Reference model, driver and scoreboard of the sur_tbl testbench
package tbl_env_pkg;
  import tbl_params_pkg::*;

  // Floor of the bank-aligned stream under the stall regime, in operations
  // per cycle.
  localparam real THROUGHPUT_FLOOR = 0.49;

  typedef enum int {
    WORD_CLEAN,
    WORD_SINGLE,
    WORD_DOUBLE,
    WORD_FIXING
  } word_state_e;

  typedef struct {
    int unsigned       cycle;
    int                addr;
    logic [DATA_W-1:0] data;
    word_state_e       state;
    logic [LANES-1:0]  lanes;
  } read_expect_t;

  typedef struct {
    int unsigned      cycle;
    int               addr;
    word_state_e      state;
    logic [LANES-1:0] lanes;
  } scrub_expect_t;

  typedef struct {
    int               addr;
    logic             double_error;
    logic [LANES-1:0] lanes;
  } report_t;

  // address map, written from the bank rule rather than from the RTL
  function automatic int bank_of(int addr);
    int fold = 0;
    for (int s = 0; s < (AW + 1) / 2; s++) fold ^= (addr >> (2 * s)) & 3;
    return fold;
  endfunction

  function automatic int address_in_bank(int bank, int row);
    int low = bank;
    for (int s = 1; s < (AW + 1) / 2; s++) low ^= (row >> (2 * (s - 1))) & 3;
    return (row << 2) | low;
  endfunction

  function automatic int random_in_bank(int bank);
    int addr;
    do addr = address_in_bank(bank, $urandom_range(BANK_DEPTH - 1));
    while (addr >= DEPTH);
    return addr;
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value;
    for (int i = 0; i < DATA_W; i += 32) value[i +: 32] = $urandom;
    return value;
  endfunction

  function automatic int lane_of_bit(int bit_index);
    if (bit_index < DATA_W) return bit_index / 64;
    return (bit_index - DATA_W) / 8;
  endfunction

  // operation launched into the modelled slot pipeline
  class tbl_op;
    bit                do_read;
    bit                do_write;
    int                read_addr;
    int                write_addr;
    logic [DATA_W-1:0] data;
    int unsigned       launch;
  endclass

  // traffic mix of one phase of random traffic
  class traffic_profile;
    rand int unsigned launch_pct;
    rand int unsigned read_pct;
    rand int unsigned write_pct;
    rand int unsigned same_key_pct;
    rand int unsigned hot_pct;
    rand int unsigned hot_keys;
    rand int unsigned bank_pct;
    rand int unsigned bank;
    rand int unsigned scrub_pct;
    rand int unsigned hold_pct;
    rand int unsigned cycles;

    constraint c_rates {
      launch_pct inside {[20:100]};
      launch_pct dist {100 := 3, [20:99] :/ 5};
      read_pct inside {[50:100]};
      write_pct inside {[50:100]};
      same_key_pct inside {[0:100]};
    }
    constraint c_keys {
      hot_pct inside {[0:80]};
      hot_keys inside {[1:12]};
      bank_pct inside {[0:90]};
      bank < 4;
    }
    constraint c_length {
      scrub_pct inside {[0:100]};
      hold_pct dist {0 := 2, [1:60] :/ 3};
      cycles inside {[500:3000]};
    }
  endclass

  // one scrub race: a single- or double-bit word, a scrub of it and writes around it
  class race_trial;
    rand bit          park_first;
    rand bit          with_write;
    rand int          write_offset;
    rand int unsigned busy_cycles;
    rand int unsigned other_writes;
    rand bit          double_error;
    rand bit          second_scrub;

    constraint c_write {
      write_offset inside {[-3:10]};
      with_write dist {1 := 4, 0 := 1};
    }
    constraint c_busy {
      busy_cycles inside {[0:12]};
      other_writes inside {[0:6]};
    }
    constraint c_error {
      double_error dist {0 := 4, 1 := 1};
      park_first dist {0 := 3, 1 := 1};
    }
  endclass

  class tbl_env;
    virtual tbl_if vif;

    // reference model
    logic [DATA_W-1:0] ref_mem   [DEPTH];
    word_state_e       ref_state [DEPTH];
    logic [LANES-1:0]  ref_lanes [DEPTH];
    int                fixing[$];

    // expected outputs
    read_expect_t      read_q[$];
    scrub_expect_t     scrub_q[$];
    report_t           report_q[$];

    // stimulus of the current cycle
    bit                rd_en;
    int                rd_addr;
    bit                wr_en;
    int                wr_addr;
    logic [DATA_W-1:0] wr_data;
    // Scrub controls: scrub_enable holds scrub_en high, and scrub_one holds it
    // high until the next scrub read is taken. walk is the address the walk
    // must take next.
    bit                scrub_enable;
    bit                scrub_one;
    bit                scrub_hold;
    bit                enable_now;
    bit                hold_now;
    bit                hold_prev;
    int                walk;
    bit                lap_due;

    // Slot pipeline as the arbiter runs it: a launch waits for the stall seen
    // one cycle earlier, the read comes read_stage cycles later and the write
    // write_stage cycles later. A write_stage of LATE_WRITES gives LATE_WRITES
    // writes after the cycle in which stall_req rises, plus the one in it. By
    // default the read data returns in the cycle of the write.
    int                read_stage  = LATE_WRITES - READ_LATENCY;
    int                write_stage = LATE_WRITES;
    tbl_op             read_pipe[$];
    tbl_op             write_pipe[$];

    int unsigned       now;
    bit                stall_prev;
    int unsigned       cycle_limit = 4_000_000;
    int unsigned       errors;

    // statistics
    int unsigned       launches;
    int unsigned       stall_cycles;
    int unsigned       stall_rises;
    int                max_count;
    int unsigned       reads_checked;
    int unsigned       scrubs_checked;
    int unsigned       reports_checked;
    int unsigned       scrub_takes;
    int unsigned       laps;
    int unsigned       held_cycles;
    int unsigned       held_reports;

    function new(virtual tbl_if vif);
      this.vif = vif;
      clear_model();
    endfunction

    function void fail(string message);
      errors++;
      $error("cycle %0d: %s", now, message);
    endfunction

    function void clear_model();
      foreach (ref_mem[a]) begin
        ref_mem[a]   = '0;
        ref_state[a] = WORD_CLEAN;
        ref_lanes[a] = '0;
      end
      fixing.delete();
      read_q.delete();
      scrub_q.delete();
      report_q.delete();
      read_pipe.delete();
      write_pipe.delete();
      rd_en        = 0;
      wr_en        = 0;
      scrub_enable = 0;
      scrub_one    = 0;
      scrub_hold   = 0;
      hold_prev    = 0;
      walk         = 0;
      lap_due      = 0;
      stall_prev   = 0;
    endfunction

    // stimulus
    function void issue_read(int addr);
      if (rd_en) $fatal(1, "two reads in cycle %0d", now);
      rd_en   = 1;
      rd_addr = addr;
    endfunction

    function void issue_write(int addr, logic [DATA_W-1:0] data);
      if (wr_en) $fatal(1, "two writes in cycle %0d", now);
      wr_en   = 1;
      wr_addr = addr;
      wr_data = data;
    endfunction

    // one scrub read, taken whenever the table finds a free bank
    task scrub_once();
      scrub_one = 1;
      while (scrub_one) tick();
    endtask

    // scrub until the walk stands at addr
    task walk_to(int addr);
      while (walk != addr) scrub_once();
    endtask

    // the first address of a bank at or after the walk
    function int walk_in_bank(int bank);
      int addr = walk;
      while (bank_of(addr) != bank) addr = (addr + 1) % DEPTH;
      return addr;
    endfunction

    function bit can_launch();
      return !stall_prev;
    endfunction

    function void launch(tbl_op op);
      op.launch = now;
      launches++;
      if (op.do_read) read_pipe.push_back(op);
      if (op.do_write) write_pipe.push_back(op);
    endfunction

    function bit pipeline_busy();
      return read_pipe.size() != 0 || write_pipe.size() != 0;
    endfunction

    // flip stored bits of one word and record what a read must report
    task inject(int addr, int bit_a, int bit_b);
      int lane_a = lane_of_bit(bit_a);
      vif.inject_bank = bank_of(addr);
      vif.inject_row  = addr >> 2;
      vif.inject_a    = bit_a;
      vif.inject_b    = bit_b;
      vif.inject_count++;
      #0;
      if (ref_state[addr] != WORD_CLEAN) $fatal(1, "injection into a word that already has an error");
      ref_lanes[addr] = '0;
      ref_lanes[addr][lane_a] = 1'b1;
      if (bit_b < 0) begin
        ref_state[addr] = WORD_SINGLE;
      end else if (lane_of_bit(bit_b) == lane_a) begin
        ref_state[addr] = WORD_DOUBLE;
      end else begin
        ref_state[addr] = WORD_SINGLE;
        ref_lanes[addr][lane_of_bit(bit_b)] = 1'b1;
      end
    endtask

    // one clock cycle: drive, model, clock edge, check
    task tick();
      tbl_op op;
      while (read_pipe.size() != 0 && read_pipe[0].launch + read_stage == now) begin
        op = read_pipe.pop_front();
        issue_read(op.read_addr);
      end
      while (write_pipe.size() != 0 && write_pipe[0].launch + write_stage == now) begin
        op = write_pipe.pop_front();
        issue_write(op.write_addr, op.data);
      end

      // idle address and data pins carry junk
      vif.rd_en      <= rd_en;
      vif.rd_addr    <= AW'(rd_en ? rd_addr : $urandom);
      vif.wr_en      <= wr_en;
      vif.wr_addr    <= AW'(wr_en ? wr_addr : $urandom);
      vif.wr_data    <= wr_en ? wr_data : random_data();
      enable_now = scrub_enable || scrub_one;
      hold_now   = scrub_hold;
      vif.scrub_en   <= enable_now;
      vif.scrub_hold <= hold_now;

      if (rd_en) read_q.push_back('{now, rd_addr, ref_mem[rd_addr], ref_state[rd_addr], ref_lanes[rd_addr]});
      if (wr_en) ref_mem[wr_addr] = wr_data;

      @(posedge vif.clk);
      check_outputs();

      // The walk takes its addresses in order, only with scrub_en and without
      // scrub_hold, and the read sees the word before the write of its cycle.
      lap_due = 0;
      if (vif.rst_n && vif.scrub_take) begin
        if (!vif.init_done) fail("scrub read before init_done");
        if (!enable_now || hold_now) fail("scrub read without scrub_en or under scrub_hold");
        if (int'(vif.scrub_walk_addr) != walk)
          fail($sformatf("scrub read of %0h, the walk is at %0h", vif.scrub_walk_addr, walk));
        scrub_q.push_back('{now, walk, ref_state[walk], ref_lanes[walk]});
        if (ref_state[walk] == WORD_SINGLE) begin
          ref_state[walk] = WORD_FIXING;
          fixing.push_back(walk);
        end
        lap_due   = (walk == DEPTH - 1);
        walk      = (walk + 1) % DEPTH;
        scrub_one = 0;
        scrub_takes++;
      end
      if (vif.rst_n && hold_now && (enable_now || vif.scrub_report_waiting)) held_cycles++;
      if (vif.rst_n && hold_now && vif.scrub_report_waiting) held_reports++;
      hold_prev = hold_now;
      if (wr_en) begin
        ref_state[wr_addr] = WORD_CLEAN;
        ref_lanes[wr_addr] = '0;
      end

      if (vif.stall_req) stall_cycles++;
      if (vif.stall_req && !stall_prev) stall_rises++;
      stall_prev = vif.stall_req;
      if (vif.buffer_count > max_count) max_count = vif.buffer_count;
      rd_en = 0;
      wr_en = 0;
      now++;
      if (now > cycle_limit) $fatal(1, "cycle limit of %0d reached", cycle_limit);
      #1;
    endtask

    function void check_flags(string what, int addr, word_state_e state, logic single, logic double_error);
      case (state)
        WORD_CLEAN:
          if (single || double_error) fail($sformatf("%s of %0h flagged an error on a clean word", what, addr));
        WORD_SINGLE:
          if (!single || double_error) fail($sformatf("%s of %0h missed a single-bit error", what, addr));
        WORD_DOUBLE:
          if (!double_error) fail($sformatf("%s of %0h missed a double-bit error", what, addr));
        WORD_FIXING:
          if (double_error) fail($sformatf("%s of %0h flagged a double-bit error on a word being fixed", what, addr));
      endcase
    endfunction

    function void check_syndrome(string what, logic [CHECK_W-1:0] syndrome, logic [LANES-1:0] lanes);
      for (int l = 0; l < LANES; l++) begin
        if ((syndrome[8*l +: 8] != 0) != lanes[l])
          fail($sformatf("%s syndrome %0h does not match lanes %b", what, syndrome, lanes));
      end
    endfunction

    // outputs of the cycle that just ended
    function void check_outputs();
      read_expect_t  read;
      scrub_expect_t scrub;
      report_t       report;
      bit            read_error = 0;

      if (!vif.rst_n) begin
        if (vif.rd_valid || vif.scrub_valid || vif.err_valid || vif.scrub_lap || vif.init_done || vif.stall_req)
          fail("output active in reset");
        return;
      end

      // lap in the cycle after the last address was taken
      if (vif.scrub_lap !== lap_due) fail($sformatf("scrub_lap is %b, expected %b", vif.scrub_lap, lap_due));
      if (vif.scrub_lap) laps++;

      // reads
      if (vif.rd_valid) begin
        if (read_q.size() == 0) begin
          fail("rd_valid without a read");
        end else begin
          read = read_q.pop_front();
          reads_checked++;
          if (read.cycle + READ_LATENCY != now) fail($sformatf("read of %0h issued in cycle %0d returned late", read.addr, read.cycle));
          check_flags("read", read.addr, read.state, vif.rd_single, vif.rd_double);
          if (read.state != WORD_DOUBLE && vif.rd_data !== read.data)
            fail($sformatf("read of %0h returned %0h, expected %0h", read.addr, vif.rd_data, read.data));
          if (vif.rd_single || vif.rd_double) begin
            read_error = 1;
            if (!vif.err_valid || int'(vif.err_addr) != read.addr || vif.err_double != vif.rd_double
                || vif.err_scrub)
              fail($sformatf("no error report for the read of %0h", read.addr));
            else
              check_syndrome("read", vif.err_syndrome, read.lanes);
            reports_checked++;
          end
        end
      end else if (read_q.size() != 0 && read_q[0].cycle + READ_LATENCY <= now) begin
        fail($sformatf("read of %0h issued in cycle %0d never returned", read_q[0].addr, read_q[0].cycle));
        void'(read_q.pop_front());
      end

      // scrub reports wait for a cycle without a read error
      if (vif.err_valid && !read_error) begin
        if (report_q.size() == 0) begin
          fail($sformatf("error report for %0h without an error", vif.err_addr));
        end else begin
          report = report_q.pop_front();
          reports_checked++;
          if (!vif.err_scrub) fail($sformatf("scrub report for %0h without err_scrub", vif.err_addr));
          if (hold_prev) fail($sformatf("scrub report for %0h left under scrub_hold", vif.err_addr));
          if (int'(vif.err_addr) != report.addr || vif.err_double != report.double_error)
            fail($sformatf("error report for %0h, expected %0h", vif.err_addr, report.addr));
          else
            check_syndrome("report", vif.err_syndrome, report.lanes);
        end
      end

      // scrub results
      if (vif.scrub_valid) begin
        if (scrub_q.size() == 0) begin
          fail("scrub_valid without a scrub");
        end else begin
          scrub = scrub_q.pop_front();
          scrubs_checked++;
          if (scrub.cycle + SCRUB_LATENCY != now) fail($sformatf("scrub of %0h taken in cycle %0d finished late", scrub.addr, scrub.cycle));
          if (int'(vif.scrub_result_addr) != scrub.addr)
            fail($sformatf("scrub result for %0h, expected %0h", vif.scrub_result_addr, scrub.addr));
          check_flags("scrub", scrub.addr, scrub.state, vif.scrub_single, vif.scrub_double);
          check_syndrome("scrub", vif.scrub_syndrome,
                         (vif.scrub_single || vif.scrub_double) ? scrub.lanes : '0);
          if (vif.scrub_single || vif.scrub_double)
            report_q.push_back('{scrub.addr, vif.scrub_double, scrub.lanes});
        end
      end else if (scrub_q.size() != 0 && scrub_q[0].cycle + SCRUB_LATENCY <= now) begin
        fail($sformatf("scrub of %0h never finished", scrub_q[0].addr));
        void'(scrub_q.pop_front());
      end
    endfunction

    // Idle cycles until the buffer and the scrub queue are empty. The walk
    // stops, so that every word being fixed has its write-back done.
    task quiesce(int cycles = BUF_DEPTH + 16);
      scrub_enable = 0;
      scrub_one    = 0;
      scrub_hold   = 0;
      while (pipeline_busy()) tick();
      repeat (cycles) tick();
      foreach (fixing[i]) begin
        if (ref_state[fixing[i]] == WORD_FIXING) begin
          ref_state[fixing[i]] = WORD_CLEAN;
          ref_lanes[fixing[i]] = '0;
        end
      end
      fixing.delete();
    endtask

    function void check_drained();
      if (read_q.size() != 0 || scrub_q.size() != 0 || report_q.size() != 0)
        fail($sformatf("%0d reads, %0d scrubs and %0d reports outstanding",
                       read_q.size(), scrub_q.size(), report_q.size()));
    endfunction

    // read every word back and compare
    task read_all();
      for (int a = 0; a < DEPTH; a++) begin
        issue_read(a);
        tick();
      end
      quiesce(8);
    endtask

    // one full lap of the walk
    task scrub_all();
      int unsigned start = scrub_takes;
      scrub_enable = 1;
      while (scrub_takes - start < DEPTH) tick();
      quiesce(8);
    endtask

    // reset in the middle of a cycle, held for a few cycles
    task apply_reset(int cycles);
      #(PERIOD / 4);
      vif.rst_n = 1'b0;
      clear_model();
      repeat (cycles) tick();
      #(PERIOD / 4);
      vif.rst_n = 1'b1;
    endtask

    // cycles from reset release until init_done shows
    task wait_init(output int sweep);
      sweep = 0;
      while (!vif.init_done) begin
        if (vif.rd_en || vif.wr_en) $fatal(1, "access before init_done");
        tick();
        sweep++;
        if (sweep > BANK_DEPTH + 64) begin
          fail("init sweep did not finish");
          return;
        end
      end
    endtask
  endclass

  class tbl_test;
    tbl_env env;
    int            hot_keys[];

    function new(virtual tbl_if vif);
      env = new(vif);
    endfunction

    function tbl_op random_op(traffic_profile profile);
      tbl_op op = new();
      op.do_read  = $urandom_range(99) < profile.read_pct;
      op.do_write = $urandom_range(99) < profile.write_pct;
      op.read_addr  = pick_addr(profile);
      op.write_addr = ($urandom_range(99) < profile.same_key_pct) ? op.read_addr : pick_addr(profile);
      op.data = random_data();
      return op;
    endfunction

    function int pick_addr(traffic_profile profile);
      if ($urandom_range(99) < profile.hot_pct) return hot_keys[$urandom_range(profile.hot_keys - 1)];
      if ($urandom_range(99) < profile.bank_pct) return random_in_bank(profile.bank);
      return $urandom_range(DEPTH - 1);
    endfunction

    function void new_hot_keys(int bank_count);
      int bank = $urandom_range(3);
      hot_keys = new[12];
      foreach (hot_keys[i]) hot_keys[i] = random_in_bank((bank + i % bank_count) % 4);
    endfunction

    task run(string scenario);
      int sweep;
      env.apply_reset(3);
      env.wait_init(sweep);
      $display("init sweep: %0d cycles for %0d words in banks of %0d", sweep, DEPTH, BANK_DEPTH);
      if (sweep != BANK_DEPTH) env.fail($sformatf("init sweep took %0d cycles, expected %0d", sweep, BANK_DEPTH));
      case (scenario)
        "random":     run_random(12);
        "same_key":   run_same_key();
        "two_keys":   run_two_keys();
        "aligned":    run_aligned();
        "scrub_race": run_scrub_race();
        "scrub_walk": run_scrub_walk();
        "ecc":        run_ecc();
        "init":       run_init();
        "raw":        run_raw();
        "reset":      run_reset();
        default:      $fatal(1, "unknown scenario %s", scenario);
      endcase
      env.quiesce();
      env.check_drained();
      $display("%0d cycles, %0d launches, %0d reads, %0d scrubs, %0d error reports checked, %0d stall cycles, largest buffer %0d",
               env.now, env.launches, env.reads_checked, env.scrubs_checked, env.reports_checked,
               env.stall_cycles, env.max_count);
    endtask

    // phases of random traffic through the slot pipeline, with the walk and scrub_hold toggled
    task run_phases(int phases);
      traffic_profile profile = new();
      for (int p = 0; p < phases; p++) begin
        if (profile.randomize() == 0) $fatal(1, "profile randomize failed");
        new_hot_keys($urandom_range(1, 4));
        repeat (profile.cycles) begin
          if (env.can_launch() && $urandom_range(99) < profile.launch_pct) env.launch(random_op(profile));
          env.scrub_enable = $urandom_range(99) < profile.scrub_pct;
          if ($urandom_range(99) < 10) env.scrub_hold = $urandom_range(99) < profile.hold_pct;
          env.tick();
        end
      end
    endtask

    task run_random(int phases);
      run_phases(phases);
      env.quiesce();
      env.read_all();
    endtask

    // one key read and written in every cycle
    task run_same_key();
      int key = $urandom_range(DEPTH - 1);
      tbl_op op;
      repeat (5000) begin
        op = new();
        op.do_read = 1;
        op.do_write = 1;
        op.read_addr = key;
        op.write_addr = key;
        op.data = random_data();
        if (env.can_launch()) env.launch(op);
        env.tick();
      end
      if (env.stall_cycles != 0) env.fail("same key stalled");
      if (env.max_count > 1) env.fail($sformatf("same key took %0d buffer entries", env.max_count));
    endtask

    // Two streams on two keys of one bank, such as orders on one account and
    // events on another. Each key is read and written by every other launch.
    task run_two_keys();
      int bank = $urandom_range(3);
      int key[2];
      tbl_op op;
      key[0] = random_in_bank(bank);
      do key[1] = random_in_bank(bank); while (key[1] == key[0]);
      for (int c = 0; c < 8000; c++) begin
        int side = (c < 4000) ? c % 2 : $urandom_range(1);
        op = new();
        op.do_read = 1;
        op.do_write = 1;
        op.read_addr = key[side];
        op.write_addr = key[side];
        op.data = random_data();
        if (env.can_launch()) env.launch(op);
        env.tick();
      end
      if (env.stall_cycles != 0) env.fail("two keys in one bank stalled");
      if (env.max_count > 2) env.fail($sformatf("two keys took %0d buffer entries", env.max_count));
    endtask

    // Distinct keys of one bank, launched whenever the stall allows. Every
    // operation needs two accesses of that bank, so half an operation per
    // cycle is the ceiling. The second phase reads in the write stage, so
    // reads hold the bank through every late write and the buffer reaches
    // the stall level plus all of them.
    task run_aligned();
      int bank = $urandom_range(3);
      int rows[$];
      int next = 0;
      real rate;
      for (int r = 0; r < BANK_DEPTH; r++) begin
        if (address_in_bank(bank, r) < DEPTH) rows.push_back(address_in_bank(bank, r));
      end
      rows.shuffle();
      for (int phase = 0; phase < 2; phase++) begin
        env.read_stage = (phase == 0) ? LATE_WRITES - READ_LATENCY : LATE_WRITES;
        env.max_count = 0;
        aligned_stream(rows, next, 2000, rate);
        aligned_stream(rows, next, 20000, rate);
        $display("aligned stream, read %0d cycles before the write: %0.4f operations per cycle, %0d stall rises, largest buffer %0d of %0d",
                 LATE_WRITES - env.read_stage, rate, env.stall_rises, env.max_count, BUF_DEPTH);
        if (env.stall_rises == 0) env.fail("aligned stream never stalled");
        if (env.max_count > BUF_DEPTH) env.fail("buffer overflow");
        if (rate < THROUGHPUT_FLOOR) env.fail($sformatf("throughput %0.4f below the floor of %0.2f", rate, THROUGHPUT_FLOOR));
        // above the ceiling only if keys came back while still parked
        if (rate > 0.5005) env.fail($sformatf("throughput %0.4f above 0.5, so the keys were not distinct", rate));
        env.quiesce();
      end
      env.read_all();
    endtask

    task aligned_stream(ref int rows[$], ref int next, input int cycles, output real rate);
      int start_cycle = env.now;
      int start_launches = env.launches;
      tbl_op op;
      repeat (cycles) begin
        if (env.can_launch()) begin
          op = new();
          op.do_read = 1;
          op.do_write = 1;
          op.read_addr = rows[next];
          op.write_addr = rows[next];
          op.data = random_data();
          next = (next + 1) % rows.size();
          env.launch(op);
        end
        env.tick();
      end
      rate = real'(env.launches - start_launches) / real'(env.now - start_cycle);
    endtask

    // scrub against parked and new writes to its own word
    task run_scrub_race();
      race_trial trial = new();
      for (int t = 0; t < 400; t++) begin
        if (trial.randomize() == 0) $fatal(1, "trial randomize failed");
        race_once(trial);
      end
      $display("scrub write-backs: %0d done, dropped for a newer write %0d before the queue, %0d direct and %0d buffered from it",
               env.vif.writebacks, env.vif.drops_early, env.vif.drops_direct, env.vif.drops_buffered);
      if (env.vif.writebacks == 0 || env.vif.drops_early == 0 || env.vif.drops_direct == 0 || env.vif.drops_buffered == 0)
        env.fail("a write-back case was never reached");
    endtask

    task race_once(race_trial trial);
      int bank = $urandom_range(3);
      int addr = env.walk_in_bank(bank);
      int bit_a = $urandom_range(WORD_W - 1);
      int bit_b = -1;
      int other;
      int waited = 0;

      env.walk_to(addr);
      env.issue_write(addr, random_data());
      env.quiesce();
      if (trial.double_error) begin
        do bit_b = $urandom_range(WORD_W - 1);
        while (bit_b == bit_a || lane_of_bit(bit_b) != lane_of_bit(bit_a));
      end
      env.inject(addr, bit_a, bit_b);

      // park a write to the word behind a read of its bank
      if (trial.park_first) begin
        do other = random_in_bank(bank); while (other == addr);
        env.issue_read(other);
        env.issue_write(addr, random_data());
        env.tick();
      end

      // writes before the scrub request
      if (trial.with_write && trial.write_offset < 0) begin
        repeat (-trial.write_offset - 1) env.tick();
        env.issue_write(addr, random_data());
        env.tick();
      end

      // let the walk take the word, keeping the bank busy for a while
      env.scrub_one = 1;
      if (trial.with_write && trial.write_offset == 0) env.issue_write(addr, random_data());
      while (env.scrub_one) begin
        if (trial.park_first && waited < 3) begin
          do other = random_in_bank(bank); while (other == addr);
          env.issue_read(other);
        end
        env.tick();
        waited++;
      end

      // after the scrub read: reads that hold back the write-back, and racing writes
      for (int k = 1; k <= 16; k++) begin
        if (k <= trial.busy_cycles) begin
          do other = random_in_bank(bank); while (other == addr);
          env.issue_read(other);
        end
        if (trial.with_write && trial.write_offset == k) begin
          env.issue_write(addr, random_data());
        end else if (k <= trial.other_writes) begin
          do other = random_in_bank(bank); while (other == addr);
          env.issue_write(other, random_data());
        end
        if (trial.second_scrub && k == 6) env.scrub_one = 1;
        env.tick();
      end
      while (env.scrub_one) env.tick();
      env.quiesce();

      // the word holds the last write, and a fixed word reads clean
      env.issue_read(addr);
      env.tick();
      env.quiesce(8);
      if (env.ref_state[addr] == WORD_DOUBLE) begin
        env.issue_write(addr, random_data());
        env.tick();
        env.quiesce(8);
      end
    endtask

    // Laps of the walk over words with single- and double-bit errors, under
    // light traffic and a scrub_hold that comes and goes. Every single is
    // fixed by the end of its lap and every double stays. Injections go one
    // per cycle, because the testbench top applies one per change of its count.
    task run_scrub_walk();
      traffic_profile profile = new();
      int addr;
      int unsigned start;
      int unsigned start_laps = env.laps;
      for (int round = 0; round < 4; round++) begin
        if (profile.randomize() with {launch_pct <= 40; hold_pct inside {[20:60]};} == 0)
          $fatal(1, "profile randomize failed");
        new_hot_keys(4);
        for (int i = 0; i < DEPTH / 8; i++) begin
          addr = $urandom_range(DEPTH - 1);
          if (env.ref_state[addr] == WORD_CLEAN)
            env.inject(addr, $urandom_range(WORD_W - 1), -1);
          env.tick();
        end
        for (int i = 0; i < DEPTH / 32; i++) begin
          addr = random_in_bank($urandom_range(3));
          if (env.ref_state[addr] == WORD_CLEAN)
            env.inject(addr, 0, DATA_W);
          env.tick();
        end
        start = env.scrub_takes;
        while (env.scrub_takes - start < DEPTH + 8) begin
          if (env.can_launch() && $urandom_range(99) < profile.launch_pct) env.launch(random_op(profile));
          env.scrub_enable = $urandom_range(99) < 90;
          if ($urandom_range(99) < 10) env.scrub_hold = $urandom_range(99) < profile.hold_pct;
          env.tick();
        end
        env.quiesce();
        env.read_all();
      end
      $display("scrub walk: %0d scrub reads, %0d laps, %0d cycles with scrub_hold in the way, %0d with a report held",
               env.scrub_takes, env.laps - start_laps, env.held_cycles, env.held_reports);
      if (env.laps - start_laps < 4) env.fail("the walk did not finish four laps");
      if (env.held_reports == 0) env.fail("scrub_hold never held a report");
    endtask

    // Reads of the word written one cycle earlier, on a few keys of one bank.
    // Reads of other words in that bank make writes park, and reads that hit
    // the buffer free the bank for drains, so the earlier write can reach the
    // read through the bank, a new entry, a rewritten entry or an entry that
    // drains in either cycle.
    task run_raw();
      int keys[$];
      int key;
      int bank;
      int last;
      int choice;
      for (int round = 0; round < 40; round++) begin
        bank = $urandom_range(3);
        keys.delete();
        while (keys.size() < 4) begin
          key = random_in_bank(bank);
          if (!(key inside {keys})) keys.push_back(key);
        end
        last = -1;
        repeat (250) begin
          if ($urandom_range(99) < 80) env.issue_write(keys[$urandom_range(3)], random_data());
          choice = $urandom_range(99);
          if (last >= 0 && choice < 50) env.issue_read(last);
          else if (choice < 75) env.issue_read(random_in_bank(bank));
          else if (choice < 90) env.issue_read(keys[$urandom_range(3)]);
          last = env.wr_en ? env.wr_addr : -1;
          env.tick();
        end
        env.quiesce();
      end
      $display("reads of the previous write: %0d direct, %0d parked, %0d coalesced, %0d rewritten while draining",
               env.vif.raw_direct, env.vif.raw_parked, env.vif.raw_coalesced, env.vif.raw_drain_rewrite);
      $display("reads of a draining entry: %0d in the same cycle, %0d in the cycle after",
               env.vif.raw_drain_same, env.vif.raw_drain_before);
      if (env.vif.raw_direct == 0 || env.vif.raw_parked == 0 || env.vif.raw_coalesced == 0
          || env.vif.raw_drain_rewrite == 0 || env.vif.raw_drain_same == 0 || env.vif.raw_drain_before == 0)
        env.fail("a read-after-write case was never reached");
    endtask

    // single- and double-bit errors in every bank and every lane
    task run_ecc();
      int addr;
      int other;
      for (int bank = 0; bank < 4; bank++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          ecc_case(bank, lane, 0);
          ecc_case(bank, lane, 1);
          ecc_case(bank, lane, 2);
          ecc_case(bank, lane, 3);
        end
      end

      // one single-bit error in each lane of one word is still correctable
      if (LANES > 1) begin
        addr = env.walk_in_bank($urandom_range(3));
        env.walk_to(addr);
        env.issue_write(addr, random_data());
        env.quiesce();
        env.inject(addr, $urandom_range(63), 64 + $urandom_range(63));
        env.issue_read(addr);
        env.tick();
        env.quiesce();
        env.scrub_once();
        env.quiesce();
        env.issue_read(addr);
        env.tick();
        env.quiesce(8);
      end

      // scrub reports wait while reads of a bad word hold the error port
      addr = env.walk_in_bank(0);
      other = random_in_bank(1);
      env.walk_to(addr);
      env.issue_write(addr, random_data());
      env.tick();
      env.issue_write(other, random_data());
      env.quiesce();
      env.inject(addr, $urandom_range(DATA_W - 1), -1);
      env.inject(other, $urandom_range(DATA_W - 1), -1);
      env.scrub_one = 1;
      for (int k = 0; k < 24; k++) begin
        env.issue_read(other);
        env.tick();
      end
      env.quiesce();
      if (env.report_q.size() != 0) env.fail("scrub report never left");
    endtask

    // kind 0: data bit, 1: check bit, 2: two data bits, 3: data and check bit
    task ecc_case(int bank, int lane, int kind);
      int addr = env.walk_in_bank(bank);
      int data_bits = (lane == LANES - 1) ? DATA_W - 64 * lane : 64;
      int data_a = 64 * lane + $urandom_range(data_bits - 1);
      int data_b;
      int check_a = DATA_W + 8 * lane + $urandom_range(7);
      int bit_a = (kind == 1) ? check_a : data_a;
      int bit_b = -1;

      if (kind == 2) begin
        do data_b = 64 * lane + $urandom_range(data_bits - 1); while (data_b == data_a);
        bit_b = data_b;
      end
      if (kind == 3) bit_b = check_a;

      env.walk_to(addr);
      env.issue_write(addr, random_data());
      env.quiesce();
      env.inject(addr, bit_a, bit_b);

      // reads report the error and never write back
      repeat (2) begin
        env.issue_read(addr);
        env.tick();
        env.tick();
      end
      env.quiesce(8);

      // scrub fixes a single-bit word and leaves a double-bit word alone
      env.scrub_once();
      env.quiesce();
      env.issue_read(addr);
      env.tick();
      env.quiesce(8);

      env.issue_write(addr, random_data());
      env.tick();
      env.quiesce(8);
      env.issue_read(addr);
      env.tick();
      env.quiesce(8);
    endtask

    // every word reads and scrubs as zero after the sweep
    task run_init();
      env.read_all();
      env.scrub_all();
    endtask

    // Reset in mid-traffic, then an access in the first cycle with init_done.
    // One round resets again halfway through the init sweep.
    task run_reset();
      int sweep;
      for (int r = 0; r < 6; r++) begin
        run_phases(1);
        env.apply_reset($urandom_range(1, 4));
        if (r == 2) begin
          repeat ($urandom_range(1, BANK_DEPTH - 2)) env.tick();
          env.apply_reset(1);
        end
        env.wait_init(sweep);
        if (sweep != BANK_DEPTH) env.fail($sformatf("init sweep after reset took %0d cycles", sweep));
        env.issue_read($urandom_range(DEPTH - 1));
        env.issue_write($urandom_range(DEPTH - 1), random_data());
        env.scrub_enable = 1;
        env.tick();
        run_phases(1);
      end
      env.quiesce();
      env.read_all();
    endtask
  endclass
endpackage
