// Self-checking testbench of the protection selectors.
`timescale 1ps / 1ps

module tb_snc;
  import am_pkg::*;
  import snc_model_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 5_000_000;
  localparam int TICK_CYCLES = 525;  // ODU4 frame at 450 MHz, for the timing test
  localparam real ODU4_FRAME_CYCLES = 525.46;
  localparam int TARGET_CYCLES = 1576;  // 3 ODU4 frames, the specification's switch time

  // Bounds of the interface: longest gap between two visits of a context, selector move after a
  // defect with zero hold-off, latest timer expiry after its H-th frame, and register read wait
  localparam int VISIT_GAP_CYCLES = 214;
  localparam int SWITCH_LIMIT_CYCLES = 217;
  localparam int TIMER_LATE_CYCLES = 432;
  localparam int READ_WAIT_CYCLES = 20;

  // The random test leaves every context one visit after each change before the next one
  localparam int SETTLE_CYCLES = VISIT_GAP_CYCLES + 16;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1111 clk = !clk;

  // A falling edge of reset at the start clears the random initial state
  initial #1 rst_n = 1'b0;

  // DUT
  logic [PORTS-1:0] port_sf;
  logic [PORTS-1:0][CONTEXTS-1:0] ctx_sf;
  am_looh_sf_t [PORTS-1:0][CONTEXTS-1:0] looh_sf;
  logic tick;
  logic wr_valid;
  am_snc_wr_t wr;
  logic wr_ready;
  logic rd_request;
  am_snc_addr_t rd_addr;
  logic rd_valid;
  am_snc_data_t rd_data;
  logic [CONTEXTS-1:0] sel_port;
  logic [CONTEXTS-1:0] sel_sf;
  logic evt_valid;
  am_snc_evt_t evt;

  am_snc u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ohm_snc_port_sf  (port_sf),
      .gdm_snc_ctx_sf   (ctx_sf),
      .looh_snc_sf      (looh_sf),
      .gmx_snc_tick     (tick),
      .csr_snc_wr_valid (wr_valid),
      .csr_snc_wr       (wr),
      .snc_csr_wr_ready (wr_ready),
      .csr_snc_rd_valid (rd_request),
      .csr_snc_rd_addr  (rd_addr),
      .snc_csr_rd_valid (rd_valid),
      .snc_csr_rd_data  (rd_data),
      .snc_sel_port     (sel_port),
      .snc_ctx_sf       (sel_sf),
      .snc_csr_evt_valid(evt_valid),
      .snc_csr_evt      (evt)
  );

  bind am_snc am_snc_chk u_chk (.*);

  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;
  int unsigned switch_events[CONTEXTS];
  snc_selector model[CONTEXTS];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog");
  end

  always @(posedge clk) begin
    if (rst_n && evt_valid) switch_events[evt.ctx]++;
  end

  function automatic void check(string what, longint got, longint expected);
    checks++;
    if (got != expected) begin
      errors++;
      if (errors < 30)
        $display("%%Error cycle %0d %s: got %0h expected %0h", cycle, what, got, expected);
    end
  endfunction

  // REGISTER ACCESS
  // A write is offered at once and held until the holding register of am_snc is free. A read
  // is one request cycle, and the address stays until the answer, as am_csr keeps it.
  int read_wait_worst = 0;

  task automatic write_reg(int ctx, int k, bit [31:0] data);
    @(negedge clk);
    wr_valid = 1'b1;
    wr.addr  = {1'b0, 7'(ctx), 2'(k)};
    wr.data  = data;
    while (!wr_ready) @(negedge clk);
    @(negedge clk);
    wr_valid = 1'b0;
  endtask

  task automatic request_read(bit status_half, int ctx, int k);
    rd_addr = {status_half, 7'(ctx), 2'(k)};
    rd_request = 1'b1;
    @(negedge clk);
    rd_request = 1'b0;
  endtask

  task automatic wait_read(output bit [31:0] data);
    int waited;
    waited = 1;
    while (!rd_valid) begin
      @(negedge clk);
      waited++;
      if (waited > 10 * READ_WAIT_CYCLES) begin
        check("register read answered", 0, 1);
        data = '0;
        return;
      end
    end
    data = rd_data;
    if (waited > read_wait_worst) read_wait_worst = waited;
    check($sformatf("read answered within %0d cycles", READ_WAIT_CYCLES),
          waited <= READ_WAIT_CYCLES, 1);
  endtask

  task automatic read_reg(bit status_half, int ctx, int k, output bit [31:0] data);
    @(negedge clk);
    request_read(status_half, ctx, k);
    wait_read(data);
  endtask

  task automatic clear_inputs();
    port_sf = '0;
    ctx_sf = '0;
    looh_sf = '0;
    tick = 1'b0;
    wr_valid = 1'b0;
    wr = '0;
    rd_request = 1'b0;
    rd_addr = '0;
  endtask

  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    foreach (model[c]) model[c].reset();
  endtask

  function automatic bit [1:0] raw_defects(int c);
    bit [1:0] raw;
    for (int p = 0; p < 2; p++) begin
      raw[p] =
          model[c].raw_defect(port_sf[p], ctx_sf[p][c], looh_sf[p][c].pm_sf, looh_sf[p][c].tcm_tsf);
    end
    return raw;
  endfunction

  function automatic void model_visit(bit counted_tick);
    foreach (model[c]) begin
      bit [1:0] raw;
      raw = raw_defects(c);
      model[c].visit(counted_tick, '{raw[0], raw[1]});
    end
  endfunction

  // Status, command and outputs of every context against the model
  task automatic check_all(bit with_config);
    bit [31:0] data;
    foreach (model[c]) begin
      bit [1:0] raw;
      raw = raw_defects(c);
      read_reg(1, c, 0, data);
      check($sformatf("ctx %0d status", c), data, model[c].read(0, 1));
      read_reg(1, c, 1, data);
      check($sformatf("ctx %0d wtr left", c), data, model[c].read(1, 1));
      read_reg(0, c, 3, data);
      check($sformatf("ctx %0d command", c), data, model[c].read(3, 0));
      if (with_config) begin
        for (int k = 0; k < 3; k++) begin
          read_reg(0, c, k, data);
          check($sformatf("ctx %0d register %0d", c, k), data, model[c].read(k, 0));
        end
      end
      check($sformatf("ctx %0d selected port", c), sel_port[c], model[c].selected);
      check($sformatf("ctx %0d selected copy failed", c), sel_sf[c], raw[model[c].selected]);
      check($sformatf("ctx %0d switches", c), switch_events[c], model[c].switches);
    end
    for (int c = CONTEXTS; c < 128; c += 13) begin
      read_reg(1, c, 0, data);
      check($sformatf("unmapped context %0d", c), data, 0);
    end
  endtask

  // RANDOM STIMULUS
  function automatic bit [31:0] random_write_data(int k);
    case (k)
      0: return {$urandom} & 32'hFFFF_FFE0 | 32'($urandom_range(0, 31));
      1:
      return ({$urandom} & 32'hFF00_0000) | ($urandom_range(
          0, 99
      ) < 40 ? 0 : 32'($urandom_range(
          1, 3
      )));
      2:
      return ({$urandom} & 32'hC000_0000) | ($urandom_range(
          0, 99
      ) < 20 ? 0 : 32'($urandom_range(
          1, 3
      )));
      default: begin
        int pick;
        pick = $urandom_range(0, 99);
        if (pick < 25) return 0;
        if (pick < 95) return 32'($urandom_range(1, 4));
        return 32'($urandom_range(5, 7));
      end
    endcase
  endfunction

  task automatic random_writes(int count);
    bit written[CONTEXTS];
    for (int i = 0; i < count; i++) begin
      int c;
      int k;
      bit [31:0] data;
      c = $urandom_range(0, CONTEXTS - 1);
      if (written[c]) continue;
      written[c] = 1;
      k = $urandom_range(0, 99) < 70 ? 3 : $urandom_range(0, 2);
      data = random_write_data(k);
      model[c].write(k, data);
      write_reg(c, k, data);
    end
  endtask

  task automatic random_defects(int count);
    @(negedge clk);
    for (int i = 0; i < count; i++) begin
      int c;
      int p;
      int pick;
      c = $urandom_range(0, CONTEXTS - 1);
      p = $urandom_range(0, 1);
      pick = $urandom_range(0, 9);
      if (pick < 6) ctx_sf[p][c] = !ctx_sf[p][c];
      else if (pick < 8) looh_sf[p][c].pm_sf = !looh_sf[p][c].pm_sf;
      else looh_sf[p][c].tcm_tsf = 6'($urandom);
    end
    for (int p = 0; p < 2; p++) begin
      if ($urandom_range(0, 99) < (port_sf[p] ? 30 : 3)) port_sf[p] = !port_sf[p];
    end
  endtask

  // One frame: tick, register writes, defect changes, then a check on quiet inputs. Every
  // context is visited between two steps, which the model takes as one visit.
  task automatic random_frame(int frame, bit with_reset);
    bit counted;
    counted = $urandom_range(0, 99) < 90;
    @(negedge clk);
    tick = counted;
    @(negedge clk);
    tick = 1'b0;
    repeat (SETTLE_CYCLES) @(negedge clk);
    model_visit(counted);
    random_writes($urandom_range(0, 12));
    model_visit(0);
    repeat (SETTLE_CYCLES) @(negedge clk);
    random_defects($urandom_range(0, 14));
    model_visit(0);
    if (with_reset) begin
      int c;
      bit [31:0] data;
      reset_dut($urandom_range(1, 6));
      // An access in the first cycle after reset
      c = $urandom_range(0, CONTEXTS - 1);
      data = {27'd0, 1'b1, 4'($urandom)};
      wr_valid = 1'b1;
      wr.addr = {1'b0, 7'(c), 2'd0};
      wr.data = data;
      model[c].write(0, data);
      @(negedge clk);
      wr_valid = 1'b0;
      model_visit(0);
      $display("cycle %0d reset in frame %0d", cycle, frame);
    end
    repeat (SETTLE_CYCLES) @(negedge clk);
    check_all(frame % 8 == 0);
  endtask

  task automatic setup_random();
    for (int c = 0; c < CONTEXTS; c++) begin
      for (int k = 0; k < 3; k++) begin
        bit [31:0] data;
        data = random_write_data(k);
        model[c].write(k, data);
        write_reg(c, k, data);
      end
    end
    repeat (SETTLE_CYCLES) @(negedge clk);
    model_visit(0);
  endtask

  task automatic test_random(int frames);
    int pairs;
    int expected_pairs[$] = '{
        LO * 16 + SF_P,
        LO * 16 + SF,
        LO * 16 + WTR,
        SF_P * 16 + FS,
        SF_P * 16 + SF,
        SF_P * 16 + MS_P,
        SF_P * 16 + WTR,
        FS * 16 + SF,
        FS * 16 + WTR,
        SF * 16 + MS_P,
        SF * 16 + WTR,
        MS_P * 16 + WTR
    };
    int requests_seen[int];
    setup_random();
    for (int f = 0; f < frames; f++) begin
      random_frame(f, f == frames / 3 || f == 2 * frames / 3);
      foreach (model[c]) requests_seen[model[c].request] = 1;
    end
    pairs = 0;
    foreach (expected_pairs[i]) begin
      bit seen;
      seen = 0;
      foreach (model[c]) if (model[c].pairs_seen.exists(expected_pairs[i])) seen = 1;
      if (seen) pairs++;
      else
        $display(
            "%%Error request pair %0d over %0d never met",
            expected_pairs[i] / 16,
            expected_pairs[i] % 16
        );
    end
    check("request pairs met", pairs, expected_pairs.size());
    check("request codes shown", requests_seen.size(), 9);
    $display("RESULT request_pairs_met %0d of %0d", pairs, expected_pairs.size());
  endtask

  // TIMING WITH REAL FRAME TICKS
  int tick_phase = 0;
  bit ticking = 0;

  always @(negedge clk) begin
    if (ticking) begin
      tick <= tick_phase == 0;
      tick_phase <= tick_phase == TICK_CYCLES - 1 ? 0 : tick_phase + 1;
    end
  end

  // Cycles from the defect to the move of every listed context
  task automatic measure_move(bit [CONTEXTS-1:0] which, bit target, output int worst);
    longint unsigned start;
    bit [CONTEXTS-1:0] moved;
    start = cycle;
    moved = '0;
    worst = -1;
    while ((moved & which) != which) begin
      @(posedge clk);
      #1;
      for (int c = 0; c < CONTEXTS; c++) begin
        if (which[c] && !moved[c] && sel_port[c] == target) begin
          moved[c] = 1;
          worst = int'(cycle - start);
        end
      end
      if (cycle - start > 20 * TICK_CYCLES) begin
        check("selector moved", 0, 1);
        return;
      end
    end
  endtask

  int worst_port = 0;
  int worst_context = 0;
  int worst_pm = 0;
  int worst_tcm = 0;

  task automatic report_switch(string what, int cycles, ref int worst);
    if (cycles > worst) worst = cycles;
    check($sformatf("%s within %0d cycles", what, SWITCH_LIMIT_CYCLES),
          cycles <= SWITCH_LIMIT_CYCLES, 1);
  endtask

  task automatic test_switch_time();
    int cycles;
    bit [CONTEXTS-1:0] all;
    all = '1;
    ticking = 1;
    for (int round = 0; round < 6; round++) begin
      bit [CONTEXTS-1:0] sf_before;
      repeat ($urandom_range(1, 600)) @(negedge clk);
      sf_before  = sel_sf;
      port_sf[0] = 1'b1;
      @(posedge clk);
      #1;
      // Port failure reaches every context in one cycle
      check("every context fails together", sel_sf, {CONTEXTS{1'b1}});
      check("no context failed before", sf_before, 0);
      measure_move(all, 1, cycles);
      report_switch("port 0 failure", cycles + 1, worst_port);
      port_sf[0] = 1'b0;
      repeat (300) @(negedge clk);
      port_sf[1] = 1'b1;
      measure_move(all, 0, cycles);
      report_switch("port 1 failure", cycles, worst_port);
      port_sf[1] = 1'b0;
      repeat (300) @(negedge clk);
    end
    for (int round = 0; round < 20; round++) begin
      int c;
      int level;
      bit [CONTEXTS-1:0] one;
      c = $urandom_range(0, CONTEXTS - 1);
      one = '0;
      one[c] = 1'b1;
      repeat ($urandom_range(1, 600)) @(negedge clk);
      case (round % 3)
        0: begin
          ctx_sf[0][c] = 1'b1;
          measure_move(one, 1, cycles);
          report_switch("context defect", cycles, worst_context);
          ctx_sf[0][c] = 1'b0;
        end
        1: begin
          looh_sf[0][c].pm_sf = 1'b1;
          measure_move(one, 1, cycles);
          report_switch("PM defect", cycles, worst_pm);
          looh_sf[0][c].pm_sf = 1'b0;
        end
        default: begin
          level = $urandom_range(1, 6);
          write_reg(c, 0, {27'd0, 1'b0, 3'(level), 1'b1});
          repeat (200) @(negedge clk);
          looh_sf[0][c].tcm_tsf[level-1] = 1'b1;
          measure_move(one, 1, cycles);
          report_switch("TCM defect", cycles, worst_tcm);
          looh_sf[0][c].tcm_tsf = '0;
          write_reg(c, 0, 32'd0);
        end
      endcase
      // Non-revertive, so a manual switch brings the context back
      repeat (200) @(negedge clk);
      write_reg(c, 3, CMD_MS_W);
      measure_move(one, 0, cycles);
      write_reg(c, 3, CMD_CLEAR);
      repeat (200) @(negedge clk);
    end
    $display("MEASURE switch_cycles port_failure_all_80 %0d (%.3f frames)", worst_port,
             real'(worst_port) / ODU4_FRAME_CYCLES);
    $display("MEASURE switch_cycles context_defect %0d (%.3f frames)", worst_context,
             real'(worst_context) / ODU4_FRAME_CYCLES);
    $display("MEASURE switch_cycles pm_defect_1plus1 %0d (%.3f frames)", worst_pm,
             real'(worst_pm) / ODU4_FRAME_CYCLES);
    $display("MEASURE switch_cycles tcm_defect_sncp %0d (%.3f frames)", worst_tcm,
             real'(worst_tcm) / ODU4_FRAME_CYCLES);
  endtask

  // Hold-off expiry, a defect that clears inside hold-off, and WTR, against the interface bounds
  task automatic test_timers();
    int cycles;
    ticking = 1;
    for (int round = 0; round < 16; round++) begin
      int c;
      int frames;
      int low;
      int high;
      bit [CONTEXTS-1:0] one;
      c = $urandom_range(0, CONTEXTS - 1);
      one = '0;
      one[c] = 1'b1;
      frames = $urandom_range(1, 4);
      low = (frames - 1) * TICK_CYCLES;
      high = frames * TICK_CYCLES + TIMER_LATE_CYCLES;
      case (round % 3)
        0: begin
          write_reg(c, 1, frames);
          repeat ($urandom_range(200, 700)) @(negedge clk);
          ctx_sf[0][c] = 1'b1;
          measure_move(one, 1, cycles);
          $display("RESULT holdoff %0d frames switched after %0d cycles", frames, cycles);
          check("hold-off not early", cycles >= low, 1);
          check("hold-off not late", cycles <= high, 1);
          ctx_sf[0][c] = 1'b0;
          repeat (200) @(negedge clk);
          write_reg(c, 3, CMD_MS_W);
          repeat (200) @(negedge clk);
          write_reg(c, 3, CMD_CLEAR);
          write_reg(c, 1, 0);
        end
        1: begin
          bit [31:0] status;
          frames = $urandom_range(2, 4);
          write_reg(c, 1, frames);
          repeat ($urandom_range(200, 700)) @(negedge clk);
          ctx_sf[0][c] = 1'b1;
          repeat ((frames - 1) * TICK_CYCLES - 200) @(negedge clk);
          read_reg(1, c, 0, status);
          check("hold-off running", status[10], 1);
          ctx_sf[0][c] = 1'b0;
          repeat ((frames + 2) * TICK_CYCLES) @(negedge clk);
          check("defect cleared inside hold-off moves nothing", sel_port[c], 0);
          read_reg(1, c, 0, status);
          check("hold-off stopped", status[11:10], 0);
          write_reg(c, 1, 0);
        end
        default: begin
          int back;
          write_reg(c, 0, 32'h10);
          write_reg(c, 2, frames);
          repeat (200) @(negedge clk);
          ctx_sf[0][c] = 1'b1;
          measure_move(one, 1, cycles);
          repeat ($urandom_range(100, 700)) @(negedge clk);
          ctx_sf[0][c] = 1'b0;
          measure_move(one, 0, back);
          $display("RESULT wtr %0d frames reverted after %0d cycles", frames, back);
          check("WTR not early", back >= low, 1);
          check("WTR not late", back <= high, 1);
          write_reg(c, 0, 32'h0);
        end
      endcase
      repeat (300) @(negedge clk);
    end
  endtask

  // ALL 80 CONTEXTS FAILING IN ONE CYCLE
  // Register traffic at the highest rate that am_snc takes stretches the sweep to its longest
  // round, so the worst move is measured with and without it.
  bit traffic_on = 0;
  int unsigned traffic_reads = 0;
  int unsigned traffic_writes = 0;

  task automatic traffic_writer();
    while (traffic_on) begin
      write_reg($urandom_range(0, CONTEXTS - 1), 1, 0);
      traffic_writes++;
    end
  endtask

  task automatic traffic_reader();
    while (traffic_on) begin
      bit [31:0] data;
      read_reg(1, $urandom_range(0, CONTEXTS - 1), 1, data);
      traffic_reads++;
    end
  endtask

  task automatic fail_all(int variant, bit port, output int cycles);
    bit [CONTEXTS-1:0] all;
    all = '1;
    repeat ($urandom_range(1, 400)) @(negedge clk);
    if (variant == 0) port_sf[port] = 1'b1;
    else ctx_sf[port] = '1;
    measure_move(all, !port, cycles);
    port_sf = '0;
    ctx_sf  = '0;
    repeat (SETTLE_CYCLES) @(negedge clk);
  endtask

  task automatic test_all_fail();
    int worst  [2];
    int cycles;
    for (int loaded = 0; loaded < 2; loaded++) begin
      worst[loaded] = 0;
      traffic_on = loaded == 1;
      if (traffic_on) begin
        fork
          traffic_writer();
          traffic_reader();
        join_none
      end
      for (int round = 0; round < 24; round++) begin
        for (int port = 0; port < 2; port++) begin
          fail_all(round % 2, port, cycles);
          if (cycles > worst[loaded]) worst[loaded] = cycles;
          check($sformatf("all 80 moved within the target (%0d cycles)", TARGET_CYCLES),
                cycles <= TARGET_CYCLES, 1);
          check($sformatf("all 80 moved within %0d cycles", SWITCH_LIMIT_CYCLES),
                cycles <= SWITCH_LIMIT_CYCLES, 1);
        end
      end
      traffic_on = 0;
      repeat (100) @(negedge clk);
    end
    check("register traffic ran", traffic_reads > 100 && traffic_writes > 100, 1);
    $display("RESULT register traffic %0d reads %0d writes, longest read wait %0d cycles",
             traffic_reads, traffic_writes, read_wait_worst);
    $display("MEASURE all_80_fail_one_cycle worst_move_cycles %0d (%.3f frames) quiet", worst[0],
             real'(worst[0]) / ODU4_FRAME_CYCLES);
    $display("MEASURE all_80_fail_one_cycle worst_move_cycles %0d (%.3f frames) register traffic",
             worst[1], real'(worst[1]) / ODU4_FRAME_CYCLES);
  endtask

  // ACCESS IN THE CYCLE OF A WRITE-BACK
  // The bench watches the sweep only to time its stimulus. It changes a defect just after one
  // visit of the context has sampled it, and asks for the access in the cycle that the next
  // visit starts, so the access takes the next slot and its RAM read comes one cycle before
  // that visit's write-back.
  int unsigned aligned = 0;

  task automatic wait_visit(int c);
    @(negedge clk);
    while (!(u_dut.visit_slot && u_dut.visit_ctx_q == 7'(c))) @(negedge clk);
  endtask

  task automatic after_visit(int c);
    wait_visit(c);
    @(negedge clk);
  endtask

  task automatic check_aligned(int c);
    bit met;
    @(negedge clk);
    met = u_dut.reg_slot && u_dut.issue_ctx == 7'(c);
    @(negedge clk);
    met = met && u_dut.s2_write_q && u_dut.s2_visit_q && u_dut.s2_ctx_q == 7'(c);
    if (met) aligned++;
    else check($sformatf("ctx %0d access met the write-back", c), 0, 1);
  endtask

  task automatic read_at_write_back(int c, bit status_half, int k, output bit [31:0] data);
    wait_visit(c);
    request_read(status_half, c, k);
    check_aligned(c);
    wait_read(data);
  endtask

  task automatic write_at_write_back(int c, int k, bit [31:0] data);
    wait_visit(c);
    wr_valid = 1'b1;
    wr.addr  = {1'b0, 7'(c), 2'(k)};
    wr.data  = data;
    @(negedge clk);
    wr_valid = 1'b0;
    check_aligned(c);
  endtask

  task automatic test_write_back_meet();
    bit [31:0] data;
    for (int round = 0; round < 40; round++) begin
      int c;
      bit [1:0] raw;
      c = $urandom_range(0, CONTEXTS - 1);
      case (round % 4)
        0: begin
          // The visit declares SF on working and moves the selector
          after_visit(c);
          ctx_sf[0][c] = 1'b1;
          model_visit(0);
          read_at_write_back(c, 1, 0, data);
          check($sformatf("ctx %0d status read at the write-back", c), data, model[c].read(0, 1));
        end
        1: begin
          // The visit drops a manual switch on SF of protection
          write_reg(c, 3, CMD_MS_P);
          model[c].write(3, CMD_MS_P);
          repeat (SETTLE_CYCLES) @(negedge clk);
          model_visit(0);
          after_visit(c);
          ctx_sf[1][c] = 1'b1;
          model_visit(0);
          read_at_write_back(c, 0, 3, data);
          check($sformatf("ctx %0d command read at the write-back", c), data, model[c].read(3, 0));
        end
        2: begin
          // The visit starts WTR, and WTR_LEFT is read at its write-back
          write_reg(c, 0, 32'h10);
          write_reg(c, 2, 7);
          model[c].write(0, 32'h10);
          model[c].write(2, 7);
          ctx_sf[0][c] = 1'b1;
          repeat (SETTLE_CYCLES) @(negedge clk);
          model_visit(0);
          after_visit(c);
          ctx_sf[0][c] = 1'b0;
          model_visit(0);
          read_at_write_back(c, 1, 1, data);
          check($sformatf("ctx %0d WTR left read at the write-back", c), data, model[c].read(1, 1));
        end
        default: begin
          // A manual switch written against the SF that the visit just declared is refused
          after_visit(c);
          ctx_sf[0][c] = 1'b1;
          model_visit(0);
          write_at_write_back(c, 3, CMD_MS_P);
          model[c].write(3, CMD_MS_P);
          read_reg(0, c, 3, data);
          check($sformatf("ctx %0d command written at the write-back", c), data, model[c].read(3, 0
                ));
        end
      endcase
      repeat (SETTLE_CYCLES) @(negedge clk);
      check_all(0);
      ctx_sf = '0;
      write_reg(c, 0, 0);
      model[c].write(0, 0);
      write_reg(c, 3, CMD_CLEAR);
      model[c].write(3, CMD_CLEAR);
      repeat (SETTLE_CYCLES) @(negedge clk);
      model_visit(0);
      raw = raw_defects(c);
      if (raw != 0) check("defects cleared", raw, 0);
      // Non-revertive, so a manual switch brings the context back to working
      write_reg(c, 3, CMD_MS_W);
      model[c].write(3, CMD_MS_W);
      repeat (SETTLE_CYCLES) @(negedge clk);
      model_visit(0);
      write_reg(c, 3, CMD_CLEAR);
      model[c].write(3, CMD_CLEAR);
      repeat (SETTLE_CYCLES) @(negedge clk);
      model_visit(0);
      check_all(0);
    end
    check("accesses that met a write-back", aligned, 40);
    $display("RESULT accesses_at_write_back %0d", aligned);
  endtask

  // MAIN
  initial begin
    string name;
    int frames;
    clear_inputs();
    foreach (model[c]) model[c] = new();
    #5 rst_n = 1'b1;
    reset_dut(4);
    if (!$value$plusargs("TEST=%s", name)) name = "random";
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 400;
    case (name)
      "random": test_random(frames);
      "timing": begin
        test_switch_time();
        test_timers();
      end
      "all_fail": test_all_fail();
      "write_back": test_write_back_meet();
      default: $fatal(1, "unknown test %s", name);
    endcase
    $display("RESULT checks %0d errors %0d", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("%%Error TEST FAILED");
    $finish;
  end

endmodule
