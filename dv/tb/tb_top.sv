// Top-level testbench of sur_top

module tb_top #(
  parameter ACCOUNTS   = 16384,
  parameter GROUPS     = 4096,
  parameter LIMITS     = 4096,
  parameter SYMBOLS    = 16384,
  parameter ORDERS     = 32768,
  parameter INDEX_SETS = 8192,
  parameter POS_SETS   = 16384,
  parameter WASH_SETS  = 4096
);

  import sur_tb_pkg::*;

`include "sur_defs.vh"
`include "sur_mem_paths.svh"

  logic clk;

  sur_tb_if u_if (
    .clk (clk)
  );

  sur_env env;

  // clock, and time_ns advancing 3 or 4 ns a cycle (25 ns every 8 cycles, 320 MHz)
  initial begin
    clk          = 1'b0;
    u_if.cycle   = 0;
    u_if.time_ns = 64'd1_700_000_000_000_000_000;
    forever #2 clk = ~clk;
  end

  // rst_n falls before the first edge. A reset that is low from time 0 gives no negedge, and
  // registers that start at random values would keep them until the first clock edge.
  initial begin
    u_if.rst_n = 1'b1;
    #1;
    u_if.rst_n = 1'b0;
  end

  always @(posedge clk) begin
    u_if.cycle   <= u_if.cycle + 1;
    u_if.time_ns <= u_if.time_ns + ((u_if.cycle % 8 == 7) ? 64'd4 : 64'd3);
  end

  sur_top #(
    .ACCOUNTS   (ACCOUNTS),
    .GROUPS     (GROUPS),
    .LIMITS     (LIMITS),
    .SYMBOLS    (SYMBOLS),
    .ORDERS     (ORDERS),
    .INDEX_SETS (INDEX_SETS),
    .POS_SETS   (POS_SETS),
    .WASH_SETS  (WASH_SETS)
  ) u_dut (
    .clk            (clk),
    .rst_n          (u_if.rst_n),
    .time_ns        (u_if.time_ns),
    .s_ord_tvalid   (u_if.s_ord_tvalid),
    .s_ord_tready   (u_if.s_ord_tready),
    .s_ord_tdata    (u_if.s_ord_tdata),
    .s_ord_tlast    (u_if.s_ord_tlast),
    .s_ord_tuser    (u_if.s_ord_tuser),
    .s_evt_tvalid   (u_if.s_evt_tvalid),
    .s_evt_tready   (u_if.s_evt_tready),
    .s_evt_tdata    (u_if.s_evt_tdata),
    .s_evt_tlast    (u_if.s_evt_tlast),
    .s_evt_tuser    (u_if.s_evt_tuser),
    .m_egr_tvalid   (u_if.m_egr_tvalid),
    .m_egr_tready   (u_if.m_egr_tready),
    .m_egr_tdata    (u_if.m_egr_tdata),
    .m_egr_tlast    (u_if.m_egr_tlast),
    .m_egr_tdest    (u_if.m_egr_tdest),
    .m_egr_tuser    (u_if.m_egr_tuser),
    .m_rej_tvalid   (u_if.m_rej_tvalid),
    .m_rej_tready   (u_if.m_rej_tready),
    .m_rej_tdata    (u_if.m_rej_tdata),
    .m_rej_tlast    (u_if.m_rej_tlast),
    .s_axil_awvalid (u_if.s_axil_awvalid),
    .s_axil_awready (u_if.s_axil_awready),
    .s_axil_awaddr  (u_if.s_axil_awaddr),
    .s_axil_wvalid  (u_if.s_axil_wvalid),
    .s_axil_wready  (u_if.s_axil_wready),
    .s_axil_wdata   (u_if.s_axil_wdata),
    .s_axil_wstrb   (u_if.s_axil_wstrb),
    .s_axil_bvalid  (u_if.s_axil_bvalid),
    .s_axil_bready  (u_if.s_axil_bready),
    .s_axil_bresp   (u_if.s_axil_bresp),
    .s_axil_arvalid (u_if.s_axil_arvalid),
    .s_axil_arready (u_if.s_axil_arready),
    .s_axil_araddr  (u_if.s_axil_araddr),
    .s_axil_rvalid  (u_if.s_axil_rvalid),
    .s_axil_rready  (u_if.s_axil_rready),
    .s_axil_rdata   (u_if.s_axil_rdata),
    .s_axil_rresp   (u_if.s_axil_rresp),
    .irq            (u_if.irq)
  );

  // Cover points of flags that the ports show only as an ingress stall
  always @(posedge clk)
    if (env != null && u_if.rst_n === 1'b1 && (u_dut.u_evt.backlog >= SUR_EVT_MARK || u_dut.tbl_stall))
      env.sb.cov.stalls(u_dut.u_evt.backlog >= SUR_EVT_MARK, {u_dut.thr_stall, u_dut.wsh_stall, u_dut.exp_stall,
                                                              u_dut.wot_stall, u_dut.ari_stall, u_dut.map_stall});

`ifndef SUR_MEM_PATHS_STUB
  // Stall requests of single tables. The unit's request merges those of all its tables and its
  // report queue, so only these tell which write buffer reached its mark.
  always @(posedge clk)
    if (env != null && u_if.rst_n === 1'b1) begin
      if (`SUR_TBL_STALL_EXPOSURE === 1'b1) env.table_stall("EXPOSURE");
      if (`SUR_TBL_STALL_POSITION === 1'b1) env.table_stall("POSITION");
      if (`SUR_TBL_STALL_INDEX === 1'b1) env.table_stall("INDEX");
      if (`SUR_TBL_STALL_ORDER === 1'b1) env.table_stall("ORDER");
      if (`SUR_TBL_STALL_PENDING === 1'b1) env.table_stall("PENDING");
      if (`SUR_TBL_STALL_EXECID === 1'b1) env.table_stall("EXECID");
      if (`SUR_TBL_STALL_WASH_LOC === 1'b1) env.table_stall("WASH_LOC");
      if (`SUR_TBL_STALL_BUCKET === 1'b1) env.table_stall("BUCKET");
    end
`endif

  // The reference model alone, against the worked examples and the exchange agent
  task automatic run_model_check(sur_cfg cfg);
    sur_model_check check;
    check = new(cfg);
    void'(check.run());
    check.exchange_loop(u_if, 1500, 1'b0);
    check.exchange_loop(u_if, 1000, 1'b1);
    if (check.errors == 0)
      $display("TEST PASSED");
    else
      $display("TEST FAILED");
    $finish;
  endtask

  task automatic run_test(sur_cfg cfg);
    sur_test test;
    longint  max_cycles;
    env = new(cfg, u_if);
    env.start();
    test = sur_make_test(cfg.test_name, env);
    if (test == null)
      test = sur_make_scrub_test(cfg.test_name, env);
    if (test == null)
      test = sur_make_long_test(cfg.test_name, env);
    if (test == null)
      test = sur_make_locate_test(cfg.test_name, env);
    if (test == null) begin
      $error("unknown test '%s' (+test=NAME)", cfg.test_name);
      $finish;
      return;
    end
    max_cycles = 2_000_000;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    $display("test %s: ACCOUNTS %0d, SYMBOLS %0d, ORDERS %0d, INDEX_SETS %0d, POS_SETS %0d, WASH_SETS %0d",
             cfg.test_name, ACCOUNTS, SYMBOLS, ORDERS, INDEX_SETS, POS_SETS, WASH_SETS);
    fork
      test.body();
      begin
        while (u_if.cycle < max_cycles)
          @(posedge clk);
        env.error($sformatf("the test ran past %0d cycles (+max_cycles)", max_cycles));
      end
    join_any
    env.finish();
  endtask

  // Test. Under the Verilator build a process goes on after its $finish, so the model check and
  // the tests are kept in separate branches and nothing follows either.
  initial begin
    sur_cfg cfg;
    cfg = new(ACCOUNTS, GROUPS, LIMITS, SYMBOLS, ORDERS, INDEX_SETS, POS_SETS, WASH_SETS);
    if (cfg.test_name == "model_check")
      run_model_check(cfg);
    else
      run_test(cfg);
  end

`ifndef SUR_MEM_PATHS_STUB
  // the tag of one way, or its payload word on one side
  task automatic inject_wash(sur_mem_req req);
    int sub;
    int set;
    sub = (req.address >> 15) & 1;
    set = req.address & 16'h7FFF;
    if (req.payload) begin
      case (2 * sub + req.side)
        0: `SUR_MEM_WASH_PAYLOAD(0).inject(set * SUR_WASH_WAYS + req.way, req.bit_a, req.bit_b);
        1: `SUR_MEM_WASH_PAYLOAD(1).inject(set * SUR_WASH_WAYS + req.way, req.bit_a, req.bit_b);
        2: `SUR_MEM_WASH_PAYLOAD(2).inject(set * SUR_WASH_WAYS + req.way, req.bit_a, req.bit_b);
        default: `SUR_MEM_WASH_PAYLOAD(3).inject(set * SUR_WASH_WAYS + req.way, req.bit_a, req.bit_b);
      endcase
    end else begin
      case (SUR_WASH_WAYS * sub + req.way)
        0:  `SUR_MEM_WASH_TAG(0).inject(set, req.bit_a, req.bit_b);
        1:  `SUR_MEM_WASH_TAG(1).inject(set, req.bit_a, req.bit_b);
        2:  `SUR_MEM_WASH_TAG(2).inject(set, req.bit_a, req.bit_b);
        3:  `SUR_MEM_WASH_TAG(3).inject(set, req.bit_a, req.bit_b);
        4:  `SUR_MEM_WASH_TAG(4).inject(set, req.bit_a, req.bit_b);
        5:  `SUR_MEM_WASH_TAG(5).inject(set, req.bit_a, req.bit_b);
        6:  `SUR_MEM_WASH_TAG(6).inject(set, req.bit_a, req.bit_b);
        7:  `SUR_MEM_WASH_TAG(7).inject(set, req.bit_a, req.bit_b);
        8:  `SUR_MEM_WASH_TAG(8).inject(set, req.bit_a, req.bit_b);
        9:  `SUR_MEM_WASH_TAG(9).inject(set, req.bit_a, req.bit_b);
        10: `SUR_MEM_WASH_TAG(10).inject(set, req.bit_a, req.bit_b);
        11: `SUR_MEM_WASH_TAG(11).inject(set, req.bit_a, req.bit_b);
        12: `SUR_MEM_WASH_TAG(12).inject(set, req.bit_a, req.bit_b);
        13: `SUR_MEM_WASH_TAG(13).inject(set, req.bit_a, req.bit_b);
        14: `SUR_MEM_WASH_TAG(14).inject(set, req.bit_a, req.bit_b);
        default: `SUR_MEM_WASH_TAG(15).inject(set, req.bit_a, req.bit_b);
      endcase
    end
  endtask

  // read-back of the tables the control port reads
  task automatic peek_table(sur_mem_req req);
    bit            valid;
    bit [    13:0] account;
    bit [    13:0] symbol;
    bit [SUR_POS_W-1:0] record;
    bit [   511:0] data;
    data = '0;
    case (req.table_id)
      SUR_TID_ACCOUNT:  `SUR_MEM_PEEK_ACCOUNT(req.address, data);
      SUR_TID_LIMIT:    `SUR_MEM_PEEK_LIMIT(req.address, data);
      SUR_TID_GROUP:    `SUR_MEM_PEEK_GROUP(req.address, data);
      SUR_TID_SYMBOL:   `SUR_MEM_PEEK_SYMBOL(req.address, data);
      SUR_TID_LOCK:     `SUR_MEM_PEEK_LOCK(req.address, data[0]);
      SUR_TID_EXPOSURE: `SUR_MEM_PEEK_EXPOSURE(req.address, data);
      SUR_TID_ORDER:    `SUR_MEM_PEEK_ORDER(req.address, data);
      SUR_TID_POSITION: begin
        for (int sub = 0; sub < 2; sub++)
          for (int set = 0; set < POS_SETS; set++)
            for (int way = 0; way < `SUR_MEM_POSITION_WAYS; way++) begin
              `SUR_MEM_PEEK_POSITION_WAY(sub, set, way, valid, account, symbol, record);
              if (valid) begin
                req.position_account.push_back(account);
                req.position_symbol.push_back(symbol);
                req.position_record.push_back(record);
              end
            end
      end
      default: req.ok = 1'b0;
    endcase
    req.data = data;
  endtask
`endif

  // error injection into the RAM models
  initial begin
    sur_mem_req req;
    wait (env != null);
    forever begin
      env.mem_box.get(req);
      req.ok   = 1'b0;
      req.bits = 0;
`ifndef SUR_MEM_PATHS_STUB
      req.ok = 1'b1;
      if (req.refills_read || req.refills_deposit) begin
        // A deposit is the jump that the refill-step assertion rules out, so that assertion is
        // killed across the one edge that would compare the deposit with the value before it.
        if (req.refills_deposit) begin
          $assertkill(0, `SUR_THR_REFILL_STEP);
          `SUR_THR_REFILLS = req.refills;
          @(posedge clk);
          #1;
          $asserton(0, `SUR_THR_REFILL_STEP);
        end
        req.refills = `SUR_THR_REFILLS;
        req.done    = 1'b1;
        continue;
      end
      if (req.peek) begin
        peek_table(req);
        req.done = 1'b1;
        continue;
      end
      case (req.table_id)
        SUR_TID_ACCOUNT: begin
          req.bits = `SUR_MEM_BITS_ACCOUNT;
          if (!req.query) begin
            `SUR_MEM_INJECT_ACCOUNT(req.address, req.bit_a, req.bit_b);
          end
        end
        SUR_TID_LIMIT: begin
          req.bits = `SUR_MEM_BITS_LIMIT;
          if (!req.query) begin
            `SUR_MEM_INJECT_LIMIT(req.address, req.bit_a, req.bit_b);
          end
        end
        SUR_TID_GROUP: begin
          req.bits = `SUR_MEM_BITS_GROUP;
          if (!req.query) begin
            `SUR_MEM_INJECT_GROUP(req.address, req.bit_a, req.bit_b);
          end
        end
        SUR_TID_SYMBOL: begin
          if (req.payload) begin
            req.bits = `SUR_MEM_BITS_REFERENCE;
            if (!req.query) begin
              `SUR_MEM_INJECT_REFERENCE(req.address, req.bit_a, req.bit_b);
            end
          end else begin
            req.bits = `SUR_MEM_BITS_SYMBOL;
            if (!req.query) begin
              `SUR_MEM_INJECT_SYMBOL(req.address, req.bit_a, req.bit_b);
            end
          end
        end
        SUR_TID_LOCK: begin
          req.bits = `SUR_MEM_BITS_LOCK;
          if (!req.query) begin
            `SUR_MEM_INJECT_LOCK(req.address, req.bit_a, req.bit_b);
          end
        end
        SUR_TID_EXPOSURE: begin
          req.bits = `SUR_MEM_BITS_EXPOSURE;
          if (!req.query) begin
            `SUR_MEM_INJECT_EXPOSURE(req.address, req.bit_a, req.bit_b);
          end
        end
        SUR_TID_POSITION: begin
          req.bits = `SUR_MEM_BITS_POSITION;
          if (!req.query) begin
            `SUR_MEM_INJECT_POSITION(req.address, req.bit_a, req.bit_b);
          end
        end
        SUR_TID_ORDER: begin
          req.bits = `SUR_MEM_BITS_ORDER;
          if (!req.query) begin
            `SUR_MEM_INJECT_ORDER(req.address, req.bit_a, req.bit_b);
          end
        end
        SUR_TID_INDEX: begin
          req.bits = `SUR_MEM_BITS_INDEX;
          if (!req.query) begin
            `SUR_MEM_INJECT_INDEX(req.address, req.bit_a, req.bit_b);
          end
        end
        SUR_TID_WASH: begin
          req.bits = req.payload ? `SUR_MEM_WASH_PAYLOAD(0).WORD_W : `SUR_MEM_BITS_WASH;
          if (!req.query) begin
            if (req.payload || req.way != 0) inject_wash(req);
            else begin
              `SUR_MEM_INJECT_WASH(req.address, req.bit_a, req.bit_b);
            end
          end
        end
        SUR_TID_WASH_LOC: begin
          req.bits = `SUR_MEM_BITS_WASH_LOC;
          if (!req.query) begin
            `SUR_MEM_INJECT_WASH_LOC(req.address, req.bit_a, req.bit_b);
          end
        end
        SUR_TID_EXECID: begin
          req.bits = `SUR_MEM_BITS_EXECID;
          if (!req.query) begin
            `SUR_MEM_INJECT_EXECID(req.address, req.bit_a, req.bit_b);
          end
        end
`ifdef SUR_MEM_INJECT_FREE
        SUR_TID_FREE: begin
          req.bits = `SUR_MEM_BITS_FREE;
          if (!req.query) begin
            `SUR_MEM_INJECT_FREE(req.address, req.bit_a, req.bit_b);
          end
        end
`endif
`ifdef SUR_MEM_INJECT_BUCKET
        SUR_TID_BUCKET: begin
          req.bits = `SUR_MEM_BITS_BUCKET;
          if (!req.query) begin
            `SUR_MEM_INJECT_BUCKET(req.address, req.bit_a, req.bit_b);
          end
        end
`endif
        default: req.ok = 1'b0;
      endcase
`endif
      req.done = 1'b1;
    end
  end

endmodule
