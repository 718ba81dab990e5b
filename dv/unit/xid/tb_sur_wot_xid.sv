// Execution-ID filter unit test against a serial model of the sets

`ifndef XID_SETS
`define XID_SETS 64
`endif

module tb_sur_wot_xid;

`include "sur_defs.vh"

  localparam int SETS       = `XID_SETS;
  localparam int W          = $clog2(SETS);
  localparam int WAYS       = SUR_EXECID_WAYS;
  localparam int LAST_STAGE = SUR_P_COMMIT;
  localparam int MAX_CYCLES = 3_000_000;
  localparam int MAX_ERRORS = 20;

  logic                       clk;
  logic                       rst_n;
  logic                       op_valid_p0;
  logic [SUR_OP_W-1:0]        op_kind_p0;
  logic [SUR_DESC_KEEP_W-1:0] op_desc_p0;
  logic [SUR_TID_W-1:0]       ctl_table_p0;
  logic [15:0]                ctl_addr_p0;
  logic                       vdt_commit_p11;
  logic                       scrub_en;
  logic                       scrub_hold;
  logic                       scrub_lap;
  logic [1:0]                 xid_hit_p9;
  logic                       xid_dbe_p9;
  logic                       xid_stall;
  logic                       xid_init_done;
  logic                       xid_ecc_valid;
  logic                       xid_ecc_double;
  logic [15:0]                xid_ecc_addr;
  logic                       xid_ecc_scrub;

  sur_wot_xid #(
    .SETS (SETS)
  ) dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .op_valid_p0    (op_valid_p0),
    .op_kind_p0     (op_kind_p0),
    .op_desc_p0     (op_desc_p0),
    .ctl_table_p0   (ctl_table_p0),
    .ctl_addr_p0    (ctl_addr_p0),
    .vdt_commit_p11 (vdt_commit_p11),
    .scrub_en       (scrub_en),
    .scrub_hold     (scrub_hold),
    .scrub_lap      (scrub_lap),
    .xid_hit_p9     (xid_hit_p9),
    .xid_dbe_p9     (xid_dbe_p9),
    .xid_stall      (xid_stall),
    .xid_init_done  (xid_init_done),
    .xid_ecc_valid  (xid_ecc_valid),
    .xid_ecc_double (xid_ecc_double),
    .xid_ecc_addr   (xid_ecc_addr),
    .xid_ecc_scrub  (xid_ecc_scrub)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int progress;

  mem_watchdog #(
    .STALL_CYCLES (50000),
    .MAX_CYCLES   (MAX_CYCLES)
  ) u_watchdog (
    .clk      (clk),
    .progress (progress)
  );

  // ---------------------------------------------------------------------------
  // Operations and the model
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [SUR_OP_W-1:0] kind;
    logic [31:0]         id;
    // table command: the table and the set
    logic [SUR_TID_W-1:0] table_id;
    logic [15:0]         addr;
    bit                  commit_wish;
    // filled in at P0 and P9
    int                  read_error;
    int                  writes_at_read;
    bit                  dbe;
  } op_t;

  typedef struct {
    bit          valid [WAYS];
    logic [31:0] id [WAYS];
    int          next;
  } set_t;

  op_t  ops [$];
  int   plan [$];
  int   stage [0:LAST_STAGE];
  set_t model_set [SETS];
  // stored error of each set: 0 none, 1 single, 2 double
  int   stored_error [SETS];
  int   set_writes [SETS];

  int   errors;
  int   cycle;
  int   launched;
  int   reports;
  int   commits;
  int   hits_base;
  int   hits_taken_only;
  int   evictions;
  int   dbe_views;
  int   stall_cycles;
  bit   stall_q;
  bit   hold;
  int   ecc_expected [$];
  int   ecc_seen [$];
  int   scrub_seen [$];
  int   clears;
  int   clear_misses;
  int   laps;
  bit   en_q;
  bit   hold_q;

  localparam logic [SUR_OP_W-1:0] REPORT_KINDS [8] = '{
    SUR_OP_EV_ACK, SUR_OP_EV_FILL, SUR_OP_EV_CANCEL_ACK, SUR_OP_EV_REPL_CLOSE, SUR_OP_EV_REPL_REJECT,
    SUR_OP_EV_CANCEL_REJ, SUR_OP_EV_EXCH_REJECT, SUR_OP_EV_UNSOL_CANCEL};
  localparam logic [SUR_OP_W-1:0] OTHER_KINDS [7] = '{
    SUR_OP_NEW, SUR_OP_CANCEL, SUR_OP_REPLACE, SUR_OP_EV_REPL_SET, SUR_OP_EV_REPL_RESTORE,
    SUR_OP_EV_REF_PRICE, SUR_OP_EV_BAD};

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors >= MAX_ERRORS)
      $fatal(1, "too many errors");
  endfunction

  // an EXECID clear of a set that exists
  function automatic bit is_clear(op_t op);
    return op.kind == SUR_OP_CTL_CLEAR && op.table_id == SUR_TID_EXECID && op.addr < SETS;
  endfunction

  function automatic int set_of(op_t op);
    return is_clear(op) ? int'(op.addr) : fold(op.id);
  endfunction

  function automatic bit is_report(logic [SUR_OP_W-1:0] kind);
    foreach (REPORT_KINDS[k])
      if (kind == REPORT_KINDS[k])
        return 1'b1;
    return 1'b0;
  endfunction

  // XOR of the W-bit chunks from bit 0, the last one padded with zeros
  function automatic int fold(logic [31:0] id);
    logic [63:0] padded;
    int folded;
    padded = {32'd0, id};
    folded = 0;
    for (int c = 0; c * W < 32; c++)
      folded ^= int'((padded >> (c * W)) & ((64'd1 << W) - 1));
    return folded;
  endfunction

  // a non-zero ID in the given set
  function automatic logic [31:0] id_in_set(int set);
    logic [31:0] id;
    do begin
      id = $urandom();
      id[W-1:0] = id[W-1:0] ^ W'(fold(id)) ^ W'(set);
    end while (id == 32'd0);
    return id;
  endfunction

  function automatic bit holds(set_t s, logic [31:0] id);
    for (int w = 0; w < WAYS; w++)
      if (s.valid[w] && s.id[w] == id)
        return 1'b1;
    return 1'b0;
  endfunction

  function automatic set_t insert(set_t s, logic [31:0] id);
    set_t result;
    result = s;
    result.valid[s.next] = 1'b1;
    result.id[s.next] = id;
    result.next = (s.next + 1) % WAYS;
    return result;
  endfunction

  function automatic void model_reset();
    set_t empty;
    for (int w = 0; w < WAYS; w++) begin
      empty.valid[w] = 1'b0;
      empty.id[w] = 32'd0;
    end
    empty.next = 0;
    for (int s = 0; s < SETS; s++) begin
      model_set[s] = empty;
      stored_error[s] = 0;
      set_writes[s] = 0;
    end
  endfunction

  function automatic int report_of(bit double, int set);
    return (int'(double) << 16) | set;
  endfunction

  // ---------------------------------------------------------------------------
  // Pipeline and checks, once a cycle at the falling edge
  // ---------------------------------------------------------------------------

  // The command fields hold still only while a command is in flight.
  task automatic drive_idle();
    bit command;
    op_valid_p0 = 1'b0;
    op_kind_p0 = SUR_OP_NONE;
    op_desc_p0 = '0;
    command = 1'b0;
    for (int k = 1; k <= LAST_STAGE; k++)
      if (stage[k] >= 0 && ops[stage[k]].kind == SUR_OP_CTL_CLEAR)
        command = 1'b1;
    if (!command) begin
      ctl_table_p0 = SUR_TID_W'($urandom());
      ctl_addr_p0 = 16'($urandom());
    end
  endtask

  task automatic step();
    int id_now;
    op_t op;
    int set;

    for (int k = LAST_STAGE; k > 0; k--)
      stage[k] = stage[k - 1];
    stage[0] = -1;
    cycle++;

    // launch, held as sur_evt does one cycle after a stall request
    drive_idle();
    if (stall_q)
      stall_cycles++;
    if (!hold && !stall_q && plan.size() > 0) begin
      id_now = plan.pop_front();
      if (id_now >= 0) begin
        stage[0] = id_now;
        op = ops[id_now];
        op_valid_p0 = 1'b1;
        op_kind_p0 = op.kind;
        op_desc_p0[SUR_E_EXEC_ID +: 32] = op.id;
        op_desc_p0[SUR_E_TYPE +: 8] = 8'hA5;
        op_desc_p0[SUR_E_TOKEN +: 32] = $urandom();
        if (op.kind == SUR_OP_CTL_CLEAR) begin
          ctl_table_p0 = op.table_id;
          ctl_addr_p0 = op.addr;
        end
        launched++;
        if (is_report(op.kind)) begin
          reports++;
          set = fold(op.id);
          ops[id_now].read_error = stored_error[set];
          ops[id_now].writes_at_read = set_writes[set];
          if (stored_error[set] != 0)
            ecc_expected.push_back(report_of(stored_error[set] == 2, set));
        end
      end
    end

    // P11: commit when wished and no double error in the view
    vdt_commit_p11 = 1'b0;
    if (stage[LAST_STAGE] >= 0) begin
      op = ops[stage[LAST_STAGE]];
      if (op.commit_wish && !op.dbe) begin
        vdt_commit_p11 = 1'b1;
        if (is_report(op.kind)) begin
          set = fold(op.id);
          if (model_set[set].valid[model_set[set].next])
            evictions++;
          model_set[set] = insert(model_set[set], op.id);
          stored_error[set] = 0;
          set_writes[set]++;
          commits++;
        end else if (is_clear(op)) begin
          set = op.addr;
          for (int w = 0; w < WAYS; w++)
            model_set[set].valid[w] = 1'b0;
          model_set[set].next = 0;
          stored_error[set] = 0;
          set_writes[set]++;
          clears++;
        end
      end
    end

    #1;
    if (stage[SUR_P_FORWARD] >= 0 && is_report(ops[stage[SUR_P_FORWARD]].kind))
      check_p9();
    progress = cycle;
  endtask

  task automatic check_p9();
    int index;
    op_t op;
    op_t ahead;
    int set;
    bit base;
    bit taken;
    bit dbe;

    index = stage[SUR_P_FORWARD];
    op = ops[index];
    set = fold(op.id);
    dbe = op.read_error == 2 && set_writes[set] == op.writes_at_read;
    ops[index].dbe = dbe;
    base = holds(model_set[set], op.id);
    taken = base;
    if (stage[SUR_P_DECIDE] >= 0) begin
      ahead = ops[stage[SUR_P_DECIDE]];
      if (is_report(ahead.kind) && fold(ahead.id) == set)
        taken = holds(insert(model_set[set], ahead.id), op.id);
      if (is_clear(ahead) && int'(ahead.addr) == set) begin
        taken = 1'b0;
        if (base)
          clear_misses++;
      end
    end
    if (xid_dbe_p9 !== dbe)
      fail($sformatf("op %0d id %08h set %0d: dbe %b, expected %b", index, op.id, set, xid_dbe_p9, dbe));
    if (dbe) begin
      dbe_views++;
      return;
    end
    if (xid_hit_p9 !== {taken, base})
      fail($sformatf("op %0d id %08h set %0d: hit %b, expected %b%b", index, op.id, set, xid_hit_p9, taken,
                     base));
    if (base)
      hits_base++;
    else if (taken)
      hits_taken_only++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      stall_q <= xid_stall;
      en_q <= scrub_en;
      hold_q <= scrub_hold;
      if (scrub_lap === 1'b1) begin
        laps++;
        if (!(en_q && !hold_q))
          fail("scrub_lap without a walk cycle");
      end
      if (xid_ecc_valid === 1'b1 && xid_ecc_scrub === 1'b1) begin
        scrub_seen.push_back(report_of(xid_ecc_double, int'(xid_ecc_addr)));
        if (hold_q)
          fail("scrub report while scrub_hold was high");
      end else if (xid_ecc_valid === 1'b1 && xid_ecc_scrub === 1'b0)
        ecc_seen.push_back(report_of(xid_ecc_double, int'(xid_ecc_addr)));
      else if (xid_ecc_valid !== 1'b0 || xid_ecc_scrub === 1'bx)
        fail("xid_ecc_valid unknown");
      if (xid_stall !== 1'b0 && xid_stall !== 1'b1)
        fail("xid_stall unknown");
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  function automatic void push_op(logic [SUR_OP_W-1:0] kind, logic [31:0] id, bit commit_wish);
    op_t op;
    op.kind = kind;
    op.id = id;
    op.table_id = SUR_TID_EXECID;
    op.addr = 16'd0;
    op.commit_wish = commit_wish;
    op.read_error = 0;
    op.writes_at_read = 0;
    op.dbe = 1'b0;
    ops.push_back(op);
    plan.push_back(ops.size() - 1);
  endfunction

  function automatic void push_gap(int cycles);
    repeat (cycles)
      plan.push_back(-1);
  endfunction

  // Slot commands always commit.
  function automatic void push_clear(logic [SUR_TID_W-1:0] table_id, logic [15:0] addr);
    op_t op;
    op.kind = SUR_OP_CTL_CLEAR;
    op.id = $urandom();
    op.table_id = table_id;
    op.addr = addr;
    op.commit_wish = 1'b1;
    op.read_error = 0;
    op.writes_at_read = 0;
    op.dbe = 1'b0;
    ops.push_back(op);
    plan.push_back(ops.size() - 1);
  endfunction

  function automatic logic [SUR_OP_W-1:0] random_report();
    return REPORT_KINDS[$urandom_range(0, 7)];
  endfunction

  task automatic drain();
    while (plan.size() > 0)
      @(negedge clk);
    repeat (LAST_STAGE + 40)
      @(negedge clk);
  endtask

  // the same ID again 1 to 13 cycles later, the first committed or not
  task automatic run_consecutive(int rounds);
    logic [31:0] id;
    for (int r = 0; r < rounds; r++) begin
      id = id_in_set($urandom_range(0, SETS - 1));
      push_op(random_report(), id, r % 4 != 3);
      push_gap(r % 13);
      push_op(random_report(), id, 1'b1);
      if (r % 5 == 0)
        push_op(random_report(), id, 1'b1);
      push_gap($urandom_range(0, 2));
    end
  endtask

  // five IDs into one set, then all five looked up
  task automatic run_evict(int rounds);
    logic [31:0] ids [5];
    int set;
    for (int r = 0; r < rounds; r++) begin
      set = $urandom_range(0, SETS - 1);
      foreach (ids[k]) begin
        ids[k] = id_in_set(set);
        push_op(random_report(), ids[k], 1'b1);
        push_gap((r % 3 == 0) ? 0 : $urandom_range(0, 3));
      end
      push_gap(r % 12);
      foreach (ids[k])
        push_op(random_report(), ids[k], 1'b0);
      push_gap($urandom_range(0, 4));
    end
  endtask

  // a few sets and a small ID pool, so repeats and evictions are common
  task automatic run_random(int count, int set_count, int pool_size);
    logic [31:0] pool [];
    int sets [];
    pool = new[pool_size];
    sets = new[set_count];
    foreach (sets[k])
      sets[k] = $urandom_range(0, SETS - 1);
    foreach (pool[k])
      pool[k] = id_in_set(sets[$urandom_range(0, set_count - 1)]);
    for (int n = 0; n < count; n++) begin
      if ($urandom_range(0, 5) == 0)
        push_op(OTHER_KINDS[$urandom_range(0, 6)], pool[$urandom_range(0, pool_size - 1)], $urandom_range(0, 1));
      else
        push_op(random_report(), pool[$urandom_range(0, pool_size - 1)], $urandom_range(0, 3) != 0);
      if ($urandom_range(0, 3) == 0)
        push_gap($urandom_range(1, 3));
    end
  endtask

  `include "ecc_lane_pick.svh"

  // flips in stored sets, then reports on them before and after they are rewritten
  task automatic run_ecc(int rounds);
    int set;
    int bit_a;
    int bit_b;
    bit double;
    logic [31:0] ids [3];
    for (int r = 0; r < rounds; r++) begin
      // a word that still holds an error could end up with three flips, so
      // only clean sets are hit
      do
        set = $urandom_range(0, SETS - 1);
      while (stored_error[set] != 0);
      foreach (ids[k]) begin
        ids[k] = id_in_set(set);
        push_op(random_report(), ids[k], 1'b1);
      end
      drain();
      hold = 1'b1;
      double = r % 3 == 2;
      pick_bits(SUR_XID_W, bit_a, bit_b);
      if (!double)
        bit_b = -1;
      dut.u_table.inject(set, bit_a, bit_b);
      stored_error[set] = double ? 2 : 1;
      @(negedge clk);
      hold = 1'b0;
      // lookups, a new ID, and more lookups in flight around its write
      foreach (ids[k])
        push_op(random_report(), ids[k], 1'b0);
      push_gap(r % 4);
      push_op(random_report(), ids[0], 1'b0);
      push_op(random_report(), id_in_set(set), 1'b1);
      for (int k = 0; k < 14; k++)
        push_op(random_report(), ids[k % 3], 1'b0);
      drain();
    end
  endtask

  // a double error injected while a clean report to the set is in flight, so
  // that its write replaces the word under the reads behind it
  task automatic run_ecc_replace(int rounds);
    int set;
    int bit_a;
    int bit_b;
    int writer;
    logic [31:0] id;
    for (int r = 0; r < rounds; r++) begin
      do
        set = $urandom_range(0, SETS - 1);
      while (stored_error[set] != 0);
      id = id_in_set(set);
      push_op(random_report(), id, 1'b1);
      drain();
      push_op(random_report(), id_in_set(set), 1'b1);
      writer = ops.size() - 1;
      push_gap(5);
      for (int k = 0; k < 10; k++)
        push_op(random_report(), (k % 2 == 0) ? id : id_in_set(set), 1'b0);
      while (stage[4] != writer)
        @(negedge clk);
      pick_bits(SUR_XID_W, bit_a, bit_b);
      dut.u_table.inject(set, bit_a, bit_b);
      stored_error[set] = 2;
      drain();
    end
  endtask

  // Clears of the few sets in use among reports to them, some for another
  // table or beyond the configured sets, which change nothing.
  task automatic run_clear(int count);
    logic [31:0] pool [];
    int sets [4];
    int pick;
    pool = new[24];
    foreach (sets[k])
      sets[k] = $urandom_range(0, SETS - 1);
    foreach (pool[k])
      pool[k] = id_in_set(sets[$urandom_range(0, 3)]);
    for (int n = 0; n < count; n++) begin
      pick = $urandom_range(0, 15);
      if (pick == 0)
        push_clear(SUR_TID_EXECID, 16'(sets[$urandom_range(0, 3)]));
      else if (pick == 1)
        push_clear(SUR_TID_W'($urandom_range(0, 11)), 16'(sets[$urandom_range(0, 3)]));
      else if (pick == 2 && SETS < 65536)
        push_clear(SUR_TID_EXECID, 16'($urandom_range(SETS, 65535)) | 16'(sets[0]));
      else
        push_op(random_report(), pool[$urandom_range(0, 23)], $urandom_range(0, 5) != 0);
      if ($urandom_range(0, 3) == 0)
        push_gap($urandom_range(1, 4));
    end
  endtask

  // The walk finds flips in resting sets: a single is written back, so a
  // lookup finds it clean, and a double stays until a report rewrites it.
  task automatic run_scrub(int rounds);
    int set;
    int bit_a;
    int bit_b;
    int flipped [$];
    bit doubles [$];
    int start;
    logic [31:0] id;
    for (int r = 0; r < rounds; r++) begin
      flipped.delete();
      doubles.delete();
      for (int k = 0; k < 3; k++) begin
        do
          set = $urandom_range(0, SETS - 1);
        while (stored_error[set] != 0 || set inside {flipped});
        push_op(random_report(), id_in_set(set), 1'b1);
        flipped.push_back(set);
      end
      drain();
      foreach (flipped[k]) begin
        pick_bits(SUR_XID_W, bit_a, bit_b);
        doubles.push_back(k == 2 || (r % 2 == 1 && k == 1));
        if (!doubles[k])
          bit_b = -1;
        dut.u_table.inject(flipped[k], bit_a, bit_b);
      end
      start = scrub_seen.size();
      scrub_en = 1'b1;
      for (int n = 0; n < 20 * SETS + 200; n++) begin
        @(negedge clk);
        scrub_hold = (n / 40) % 4 == 3;
      end
      scrub_hold = 1'b0;
      scrub_en = 1'b0;
      repeat (40)
        @(negedge clk);
      foreach (flipped[k]) begin
        int times;
        times = 0;
        for (int i = start; i < scrub_seen.size(); i++)
          if (scrub_seen[i] == report_of(doubles[k], flipped[k]))
            times++;
        if (doubles[k] ? times < 2 : times != 1)
          fail($sformatf("set %0d (double %b) reported %0d times by the walk", flipped[k], doubles[k], times));
        stored_error[flipped[k]] = doubles[k] ? 2 : 0;
      end
      for (int i = start; i < scrub_seen.size(); i++)
        if (!((scrub_seen[i] & 16'hFFFF) inside {flipped}))
          fail($sformatf("walk report %05h of a clean set", scrub_seen[i]));
      // lookups, then a clear of each set, which a double needs, then lookups
      // again
      foreach (flipped[k])
        push_op(random_report(), id_in_set(flipped[k]), 1'b0);
      push_gap(4);
      foreach (flipped[k])
        push_clear(SUR_TID_EXECID, 16'(flipped[k]));
      foreach (flipped[k]) begin
        id = id_in_set(flipped[k]);
        push_op(random_report(), id, 1'b1);
        push_gap(k);
        push_op(random_report(), id, 1'b0);
      end
      drain();
    end
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    plan.delete();
    foreach (stage[k])
      stage[k] = -1;
    drive_idle();
    vdt_commit_p11 = 1'b0;
    model_reset();
    repeat ($urandom_range(1, 4))
      @(negedge clk);
    rst_n = 1'b1;
    while (xid_init_done !== 1'b1)
      @(posedge clk);
  endtask

  // reset with reports in flight, then the pointers start at way 0 again
  task automatic run_reset(int rounds);
    for (int r = 0; r < rounds; r++) begin
      run_random(200, 2, 12);
      repeat ($urandom_range(20, 200))
        @(negedge clk);
      apply_reset();
      run_evict(4);
      drain();
    end
  endtask

  function automatic void require(bit condition, string what);
    if (!condition)
      fail($sformatf("scenario did not reach: %s", what));
  endfunction

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n)
        step();
    end
  end

  initial begin
    string scenario;
    int count;

    if (!$value$plusargs("scenario=%s", scenario))
      scenario = "random";
    if (!$value$plusargs("count=%d", count))
      count = 1000;
    foreach (stage[k])
      stage[k] = -1;
    model_reset();
    drive_idle();
    vdt_commit_p11 = 1'b0;
    scrub_en = 1'b0;
    scrub_hold = 1'b0;
    hold = 1'b0;
    rst_n = 1'b0;
    repeat (5)
      @(posedge clk);
    rst_n = 1'b1;
    while (xid_init_done !== 1'b1)
      @(posedge clk);
    $display("init done after %0d cycles", cycle);

    case (scenario)
      "consecutive": run_consecutive(count);
      "evict": run_evict(count);
      "random": run_random(count, 6, 40);
      "spread": run_random(count, SETS, 4 * SETS);
      "ecc": run_ecc(count);
      "ecc_replace": run_ecc_replace(count);
      "reset": run_reset(count);
      "clear": run_clear(count);
      "scrub": run_scrub(count);
      "scrub_random": begin
        scrub_en = 1'b1;
        fork
          run_random(count, 6, 40);
          while (scrub_en) begin
            @(negedge clk);
            scrub_hold = $urandom_range(0, 5) == 0;
          end
        join_any
        drain();
        scrub_en = 1'b0;
        scrub_hold = 1'b0;
      end
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase
    drain();

    ecc_expected.sort();
    ecc_seen.sort();
    if (ecc_expected.size() != ecc_seen.size())
      fail($sformatf("%0d ECC reports, expected %0d", ecc_seen.size(), ecc_expected.size()));
    else
      foreach (ecc_expected[i])
        if (ecc_expected[i] != ecc_seen[i])
          fail($sformatf("ECC report %05h, expected %05h", ecc_seen[i], ecc_expected[i]));

    require(hits_base > 0 && commits > 0, "hits and commits");
    case (scenario)
      "consecutive": require(hits_taken_only > 0, "a duplicate of the report one ahead");
      "evict": require(evictions > 0, "evictions");
      "random", "reset": require(evictions > 0 && hits_taken_only > 0, "evictions and duplicates one ahead");
      "ecc": require(dbe_views > 0 && ecc_seen.size() > dbe_views, "single and double errors");
      "ecc_replace": require(ecc_seen.size() > 0 && dbe_views == 0, "double errors replaced in flight");
      "clear": require(clears > 0 && clear_misses > 0 && hits_taken_only > 0, "clears, also one ahead of a hit");
      "scrub": require(scrub_seen.size() > 0 && dbe_views > 0 && laps > 0, "walk reports, laps and doubles");
      "scrub_random": require(laps > 0 && scrub_seen.size() == 0, "laps and no walk reports");
      default: ;
    endcase

    $display("scenario %s: %0d operations, %0d reports, %0d commits, %0d evictions, hits %0d, hits with the one ahead only %0d, double-error views %0d, ECC reports %0d, stall cycles %0d, clears %0d, hits lost to a clear ahead %0d, walk reports %0d, laps %0d",
             scenario, launched, reports, commits, evictions, hits_base, hits_taken_only, dbe_views,
             ecc_seen.size(), stall_cycles, clears, clear_misses, scrub_seen.size(), laps);
    if (errors == 0)
      $display("TEST PASSED");
    else
      $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
