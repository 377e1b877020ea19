package am_top_irq_tests;
  import am_pkg::*;
  import am_tb_pkg::*;
  import am_top_tests::*;

  // REGISTERS
  localparam bit [15:0] REG_IRQ_ENABLE = 16'h0014;
  localparam bit [15:0] REG_CTX_LIVE = 16'h5000;  // + 16 per context + 4 per counter
  localparam bit [15:0] REG_CTX_LOOH_CFG = 16'h8400;
  localparam bit [31:0] CFG_ENABLE = 32'h1;
  localparam bit [31:0] IRQ_ALL = 32'h1F_FFFF;

  // Port counters
  localparam int unsigned COUNT_FEC_UNCORRECTABLE = 3;
  localparam int unsigned COUNT_JC = 23;

  // IRQ_STATUS bits
  localparam int unsigned IRQ_LOF = 0;  // + port
  localparam int unsigned IRQ_LOM = 2;
  localparam int unsigned IRQ_LOS = 4;
  localparam int unsigned IRQ_SF = 6;
  localparam int unsigned IRQ_ING_OVERFLOW = 8;
  localparam int unsigned IRQ_EGR_OVERFLOW = 9;
  localparam int unsigned IRQ_JC = 10;
  localparam int unsigned IRQ_FEC = 11;
  localparam int unsigned IRQ_TX_FIFO = 13;
  localparam int unsigned IRQ_TABLE = 15;
  localparam int unsigned IRQ_TICK = 16;
  localparam int unsigned IRQ_SWITCH = 17;
  localparam int unsigned IRQ_LO = 19;
  localparam int unsigned IRQ_QUEUE = 20;

  // LRX_STATUS bits
  localparam int unsigned LRX_LOF = 1;
  localparam int unsigned LRX_LOM = 3;
  localparam int unsigned LRX_LOS = 4;

  localparam int unsigned LINE_LOM_FRAMES = 8;  // as configure_lines writes it

  // A port failure reaches the selectors of contexts that carry no traffic,
  // which have no command and move to the other port
  localparam bit [31:0] IDLE_SWITCHES = 32'h1 << IRQ_SWITCH;

  // IRQ_STATUS EVENTS
  // Each event is caused on its own, with every bit cleared before. The bit
  // must then be set, stay set once its cause has gone, drive irq only through
  // its IRQ_MASK bit, ignore a write of 0 and clear on a write of 1. Bits that
  // the same cause may also set are listed with it, and any other bit is an
  // error. Bit 20 cannot be caused in a legal configuration and must stay
  // clear. The rule for an event in the cycle of a write of 1 is checked on
  // bit 16 (pm_tick) and bit 8 (a word for context 100), whose cycles the
  // bench controls.
  class am_irq_events_test extends am_channel_test;
    am_top_context target;
    am_tb_client foreign;
    int unsigned bits_checked;
    bit watching;
    longint unsigned irq_high_edge;
    longint unsigned irq_low_edge;
    longint unsigned foreign_edge;

    function new(am_tb_env env);
      am_tb_lo_stream stream;
      super.new(env);
      bits_checked = 0;
      stream = new(100);
      foreign = new(stream, 0.0);
      env.ingress.add(foreign);
    endfunction

    task read_events(output bit [31:0] events);
      env.reg_read(REG_IRQ_STATUS, events);
      if (events[IRQ_QUEUE]) env.scoreboard.error($sformatf("IRQ_STATUS %08h has bit 20", events));
    endtask

    task clear_events(string when);
      bit [31:0] events;
      env.reg_write(REG_IRQ_STATUS, IRQ_ALL);
      read_events(events);
      if (events != 0) note($sformatf("%s: IRQ_STATUS %08h right after a clear of every bit", when, events));
    endtask

    task wait_event(string name, int unsigned bit_index, int unsigned frames);
      bit [31:0] events;
      longint unsigned limit;
      limit = env.cycle_count + longint'(real'(frames * OTU_BEATS) / LINE_RATE);
      do begin
        read_events(events);
        if (events[bit_index]) return;
        env.wait_cycles(50);
      end while (env.cycle_count < limit);
      env.scoreboard.error($sformatf("%s: bit %0d not set within %0d frames (IRQ_STATUS %08h)", name,
                                     bit_index, frames, events));
    endtask

    task wait_port_status(int p, int unsigned bit_index, bit wanted, int unsigned frames);
      bit [31:0] status;
      longint unsigned limit;
      limit = env.cycle_count + longint'(real'(frames * OTU_BEATS) / LINE_RATE);
      do begin
        read_port(p, (bit_index == 8) ? REG_OHM_STATUS : REG_LRX_STATUS, status);
        if (status[(bit_index == 8) ? 0 : bit_index] == wanted) return;
        env.wait_cycles(50);
      end while (env.cycle_count < limit);
      abort($sformatf("port %0d status bit %0d never %0b", p, bit_index, wanted));
    endtask

    // Set, sticky, masked and cleared by a write of 1 only
    task expect_event(string name, int unsigned bit_index, bit [31:0] also);
      bit [31:0] events;
      bit [31:0] mask;
      bit [31:0] others;
      mask = 32'h1 << bit_index;
      read_events(events);
      $display("RESULT irq_%s bit %0d irq_status %08h", name, bit_index, events);
      if (!events[bit_index]) begin
        env.scoreboard.error($sformatf("%s: IRQ_STATUS %08h without bit %0d", name, events, bit_index));
        return;
      end
      if ((events & ~(mask | also)) != 0) begin
        env.scoreboard.error($sformatf("%s: IRQ_STATUS %08h, only bit %0d and %08h may be set", name,
                                       events, bit_index, also));
      end

      // IRQ_MASK
      env.reg_write(REG_IRQ_ENABLE, 32'h0);
      env.wait_cycles(4);
      if (env.ctl_vif.irq !== 1'b0) env.scoreboard.error($sformatf("%s: irq with IRQ_MASK 0", name));
      env.reg_write(REG_IRQ_ENABLE, mask);
      env.wait_cycles(4);
      if (env.ctl_vif.irq !== 1'b1) env.scoreboard.error($sformatf("%s: no irq with its mask bit", name));
      env.reg_write(REG_IRQ_ENABLE, IRQ_ALL & ~(mask | also));
      env.wait_cycles(4);
      read_events(others);
      if (env.ctl_vif.irq !== ((others & ~(mask | also)) != 0)) begin
        env.scoreboard.error($sformatf("%s: irq %0b with every other bit enabled", name, env.ctl_vif.irq));
      end

      // WRITE OF 0, THEN 1
      env.reg_write(REG_IRQ_ENABLE, mask);
      env.reg_write(REG_IRQ_STATUS, 32'h0);
      read_events(events);
      if (!events[bit_index] || env.ctl_vif.irq !== 1'b1) begin
        env.scoreboard.error($sformatf("%s: bit %0d lost to a write of 0 (IRQ_STATUS %08h)", name,
                                       bit_index, events));
      end
      env.reg_write(REG_IRQ_STATUS, mask);
      env.wait_cycles(4);
      read_events(events);
      if (events[bit_index] || env.ctl_vif.irq !== 1'b0) begin
        env.scoreboard.error($sformatf("%s: bit %0d after its write of 1 (IRQ_STATUS %08h irq %0b)", name,
                                       bit_index, events, env.ctl_vif.irq));
      end
      env.reg_write(REG_IRQ_ENABLE, 32'h0);
      bits_checked++;
    endtask

    // PORT EVENTS
    task port_los(int p);
      string name;
      bit [31:0] also;
      name = $sformatf("los%0d", p);
      also = (32'h1 << (IRQ_SF + p)) | (32'h1 << (IRQ_FEC + p)) | (32'h1 << IRQ_JC) | IDLE_SWITCHES;
      clear_events(name);
      note($sformatf("port %0d loses signal", p));
      set_link(p, LINK_LOS);
      wait_port_status(p, LRX_LOS, 1, 20);
      wait_port_status(p, 8, 1, 20);
      // Both edges of server failure: the bit is cleared after the first and
      // set again by the second, while the LOS bit stays
      expect_event($sformatf("sf%0d_declared", p), IRQ_SF + p, also | (32'h1 << (IRQ_LOS + p)));
      set_link(p, LINK_CLEAN);
      wait_port_status(p, LRX_LOS, 0, 20);
      wait_port_bank(p);
      wait_port_status(p, 8, 0, 20);
      expect_event(name, IRQ_LOS + p, also);
      expect_event($sformatf("sf%0d_cleared_after_los", p), IRQ_SF + p, also);
    endtask

    task port_lof(int p);
      string name;
      bit [31:0] also;
      name = $sformatf("lof%0d", p);
      also = (32'h1 << (IRQ_SF + p)) | (32'h1 << (IRQ_FEC + p)) | (32'h1 << IRQ_JC) |
          (32'h1 << (IRQ_LOM + p)) | IDLE_SWITCHES;
      clear_events(name);
      note($sformatf("port %0d receives random words", p));
      set_link(p, LINK_GARBAGE);
      wait_port_status(p, LRX_LOF, 1, 40);
      set_link(p, LINK_CLEAN);
      wait_port_bank(p);
      expect_event(name, IRQ_LOF + p, also);
    endtask

    task port_lom(int p);
      string name;
      name = $sformatf("lom%0d", p);
      clear_events(name);
      plan_mfas(p, 5 + LINE_LOM_FRAMES + 3);
      note($sformatf("port %0d MFAS errors until LOM", p));
      wait_port_status(p, LRX_LOM, 1, 40);
      wait_channel(p);
      wait_port_status(p, LRX_LOM, 0, 40);
      wait_port_bank(p);
      expect_event(name, IRQ_LOM + p, (32'h1 << (IRQ_SF + p)) | IDLE_SWITCHES);
    endtask

    task fec_uncorrectable(int p);
      string name;
      bit [31:0] prior;
      bit [31:0] later;
      am_tb_frame_fault fault;
      name = $sformatf("fec%0d", p);
      clear_events(name);
      read_counter(p, COUNT_FEC_UNCORRECTABLE, prior);
      fault = new();
      fault.parity_bytes = 9;
      faults[p].plan.push_back(fault);
      wait_channel(p);
      wait_event(name, IRQ_FEC + p, 10);
      read_counter(p, COUNT_FEC_UNCORRECTABLE, later);
      $display("RESULT %s_uncorrectable_codewords %0d", name, later - prior);
      if (later - prior != 1) env.scoreboard.error($sformatf("%s: %0d uncorrectable codewords counted", name,
                                                              later - prior));
      expect_event(name, IRQ_FEC + p, 0);
    endtask

    // The JC of the standby copy is hit, so egress sees nothing of it. The
    // JC3 codeword gets 8 more errors, so the decoder passes it unchanged.
    // +JC_PORT=0 hits the selected copy instead, for a run by hand.
    task jc_error();
      bit [31:0] prior[2];
      bit [31:0] later[2];
      am_tb_scoreboard spare;
      am_tb_line_monitor seen;
      int p;
      if (!$value$plusargs("JC_PORT=%d", p)) p = 1;
      spare = new();
      seen = new(p, env.tables, spare);
      seen.demap_enable = 0;
      faults[p].rx_view = seen;
      clear_events("jc");
      read_counter(p, COUNT_JC, prior[0]);
      env.reg_read(REG_CTX_LIVE + 16'(16 * target.ctx + 8), prior[1]);
      faults[p].jc_index = target.lowest_slot();
      faults[p].jc_uncorrectable = 1;
      faults[p].jc_hits_left = 1;
      note($sformatf("JC CRC of ctx %0d hit on port %0d", target.ctx, p));
      wait_channel(p);
      // The JC is checked in the scan after frame 79, up to 79 frames after the hit
      wait_event("jc", IRQ_JC, 82);
      read_counter(p, COUNT_JC, later[0]);
      env.reg_read(REG_CTX_LIVE + 16'(16 * target.ctx + 8), later[1]);
      faults[p].rx_view = null;
      $display("RESULT jc_errors port%0d %0d ctx %0d, JC bytes hit %0d at index %0d", p,
               later[0] - prior[0], later[1] - prior[1], faults[p].jc_hit, faults[p].jc_index);
      // A monitor behind the channel sees the JC CRC error where the receiver does
      $display("RESULT jc_crc_errors_behind_the_channel %0d of %0d frames", seen.jc_crc_errors, seen.frames);
      if (later[0] - prior[0] != 1 || later[1] - prior[1] != 1) begin
        env.scoreboard.error($sformatf("JC error counted %0d on port %0d and %0d on ctx %0d",
                                       later[0] - prior[0], p, later[1] - prior[1], target.ctx));
      end
      expect_event("jc", IRQ_JC, 32'h1 << (IRQ_FEC + p));
    endtask

    // A forced switch is refused while the protection copy has a signal fail
    task protection_switch();
      bit [15:0] command;
      bit [31:0] status;
      longint unsigned limit;
      command = REG_SNC_COMMAND + 16'(16 * target.ctx);
      limit = env.cycle_count + longint'(real'(200 * OTU_BEATS) / LINE_RATE);
      do begin
        env.reg_read(REG_SNC_STATUS + 16'(16 * target.ctx), status);
        if (status[7] || status[9]) env.wait_frames(1);
      end while ((status[7] || status[9]) && env.cycle_count < limit);
      $display("RESULT switch_snc_status_before %08h", status);
      clear_events("switch");
      env.scoreboard.switch_expected[target.ctx] = 1;
      note($sformatf("ctx %0d forced to port 1", target.ctx));
      // The command is checked against the request of the last visit, so FS
      // waits for a visit after the clear
      env.reg_write(command, 32'd0);
      env.wait_cycles(500);
      env.reg_write(command, 32'd2);
      wait_event("switch", IRQ_SWITCH, 4);
      expect_event("switch_to_port1", IRQ_SWITCH, 0);
      env.wait_frames(10);
      env.reg_write(command, 32'd1);
      wait_event("switch", IRQ_SWITCH, 4);
      expect_event("switch_to_port0", IRQ_SWITCH, 0);
      env.wait_frames(10);
    endtask

    // A sink TCM1 sees the client's STAT 000 and declares LTC
    task lo_defect();
      clear_events("lo");
      note($sformatf("ctx %0d TCM1 sink", target.ctx));
      env.reg_write(REG_CTX_LOOH_CFG + 16'(4 * target.ctx), CFG_ENABLE | (32'h2 << 4));
      wait_event("lo", IRQ_LO, int'(12.0 * lo_frame_cycles(target) / 525.5) + 10);
      expect_event("lo_defect", IRQ_LO, 0);
      env.reg_write(REG_CTX_LOOH_CFG + 16'(4 * target.ctx), 32'h0);
      env.wait_frames(10);
    endtask

    task egress_overflow();
      bit [31:0] prior;
      bit [31:0] later;
      clear_events("egress");
      env.reg_read(REG_CTX_LIVE + 16'(16 * target.ctx + 4), prior);
      note("egress stalls for 8,000 cycles");
      env.sink.stall_left = 8000;
      env.wait_cycles(8200);
      wait_event("egress", IRQ_EGR_OVERFLOW, 4);
      env.reg_read(REG_CTX_LIVE + 16'(16 * target.ctx + 4), later);
      $display("RESULT egress_overflows ctx %0d %0d", target.ctx, later - prior);
      if (later == prior) env.scoreboard.error("no egress overflow counted");
      expect_event("egress_overflow", IRQ_EGR_OVERFLOW, 0);
    endtask

    task table_switch();
      clear_events("table");
      write_bank(!bank);
      switch_to(!bank);
      expect_event("table_switch", IRQ_TABLE, 0);
      write_bank(!bank);
    endtask

    task ingress_foreign();
      clear_events("ingress");
      foreign.running = 1;
      foreign.pending = 1;
      wait_event("ingress", IRQ_ING_OVERFLOW, 2);
      expect_event("ingress_context_100", IRQ_ING_OVERFLOW, 0);
    endtask

    // SAME-CYCLE RULE
    // irq follows the bit after a fixed delay, so the edge at which irq rises
    // after an event and falls after a write of 1 give the write whose effect
    // lands in the event's cycle. Writes up to that one leave the bit set,
    // later ones clear it.
    task watch_irq();
      bit last;
      last = env.ctl_vif.irq;
      while (watching) begin
        @(posedge env.ctl_vif.clk);
        if (env.ctl_vif.irq === 1'b1 && last !== 1'b1 && irq_high_edge == 0) irq_high_edge = edge_now();
        if (env.ctl_vif.irq === 1'b0 && last === 1'b1 && irq_low_edge == 0) irq_low_edge = edge_now();
        if (env.ing_vif.tvalid && env.ing_vif.tready && env.ing_vif.tdest == 7'd100) begin
          foreign_edge = edge_now();
        end
        last = env.ctl_vif.irq;
      end
    endtask

    // Returns the edge of the later of the two write handshakes
    task timed_write(bit [15:0] address, bit [31:0] data, output longint unsigned handshake);
      bit address_done;
      bit data_done;
      env.axil.vif.awaddr <= address;
      env.axil.vif.awvalid <= 1'b1;
      env.axil.vif.wdata <= data;
      env.axil.vif.wstrb <= 4'hF;
      env.axil.vif.wvalid <= 1'b1;
      env.axil.vif.bready <= 1'b1;
      address_done = 0;
      data_done = 0;
      while (!(address_done && data_done)) begin
        @(posedge env.ctl_vif.clk);
        if (env.axil.vif.awvalid && env.axil.vif.awready) begin
          address_done = 1;
          env.axil.vif.awvalid <= 1'b0;
        end
        if (env.axil.vif.wvalid && env.axil.vif.wready) begin
          data_done = 1;
          env.axil.vif.wvalid <= 1'b0;
        end
      end
      handshake = edge_now();
      do @(posedge env.ctl_vif.clk); while (!env.axil.vif.bvalid);
      env.axil.vif.bready <= 1'b0;
    endtask

    // The event's edge: the edge that samples pm_tick, or the ingress handshake
    task launch(int unsigned bit_index, output longint unsigned at);
      if (bit_index == IRQ_TICK) begin
        env.ctl_vif.pm_tick <= 1'b1;
        @(posedge env.ctl_vif.clk);
        at = edge_now();
        env.ctl_vif.pm_tick <= 1'b0;
      end else begin
        foreign_edge = 0;
        foreign.running = 1;
        foreign.pending = 1;
        while (foreign_edge == 0) @(posedge env.ctl_vif.clk);
        at = foreign_edge;
      end
    endtask

    task same_cycle(int unsigned bit_index);
      longint unsigned event_edge;
      longint unsigned write_edge;
      longint unsigned rise;
      longint unsigned fall;
      longint unsigned coincide;
      bit [31:0] events;
      int hits;
      string name;
      name = $sformatf("same_cycle_bit%0d", bit_index);
      env.reg_write(REG_IRQ_ENABLE, 32'h1 << bit_index);
      clear_events(name);
      watching = 1;
      fork
        watch_irq();
      join_none

      // DELAYS
      irq_high_edge = 0;
      launch(bit_index, event_edge);
      env.wait_cycles(40);
      rise = irq_high_edge - event_edge;
      irq_low_edge = 0;
      timed_write(REG_IRQ_STATUS, 32'h1 << bit_index, write_edge);
      env.wait_cycles(20);
      fall = irq_low_edge - write_edge;
      $display("RESULT %s event_to_irq_edges %0d write_to_irq_edges %0d", name, rise, fall);
      if (irq_high_edge == 0 || irq_low_edge == 0 || rise > 30 || fall > 15) begin
        watching = 0;
        env.scoreboard.error($sformatf("%s: irq did not follow the bit", name));
        return;
      end

      // SWEEP
      // The event is launched 12 cycles into each try and the write aimed at
      // the planned offset from its cycle. Offsets are judged from the edges
      // seen, and the sweep is repeated until one write met the event.
      hits = 0;
      for (int round = 0; round < 3 && hits == 0; round++) begin
        for (int planned = -4; planned <= 4; planned++) begin
          int offset;
          int lead;
          bit want;
          env.reg_write(REG_IRQ_STATUS, IRQ_ALL);
          env.wait_cycles(10);
          lead = 12 + int'(rise) - int'(fall) + planned;
          if (lead < 0) lead = 0;
          fork
            begin
              env.wait_cycles(12);
              launch(bit_index, event_edge);
            end
            begin
              env.wait_cycles(lead);
              timed_write(REG_IRQ_STATUS, 32'h1 << bit_index, write_edge);
            end
          join
          env.wait_cycles(20);
          read_events(events);
          coincide = event_edge + rise - fall;
          offset = int'(write_edge) - int'(coincide);
          want = offset <= 0;
          if (offset == 0) hits++;
          $display("RESULT %s write_offset %0d bit %0b", name, offset, events[bit_index]);
          if (events[bit_index] != want) begin
            env.scoreboard.error($sformatf("%s: write %0d edges from the event's cycle leaves the bit %0b",
                                           name, offset, events[bit_index]));
          end
        end
      end
      watching = 0;
      if (hits == 0) env.scoreboard.error($sformatf("%s: no write met the event's cycle", name));
      env.reg_write(REG_IRQ_STATUS, IRQ_ALL);
      env.reg_write(REG_IRQ_ENABLE, 32'h0);
      env.wait_cycles(4);
    endtask

    task run();
      bit [31:0] events;
      env.watchdog_cycles = 900_000;
      env.sink.stall_percent = 2;
      env.track_switches = 1;
      reset_first();
      measure_clock();
      target = add_plain(ODUFLEX, 20, 0, flex_nominal(20));
      bring_up_flex(60);
      set_lenient(1);
      set_ais_allowed(1);
      read_events(events);
      $display("RESULT irq_status_after_bring_up %08h", events);

      table_switch();
      ingress_foreign();
      same_cycle(IRQ_ING_OVERFLOW);
      same_cycle(IRQ_TICK);
      fec_uncorrectable(0);
      fec_uncorrectable(1);
      jc_error();
      protection_switch();
      lo_defect();
      egress_overflow();
      for (int p = PORTS - 1; p >= 0; p--) begin
        port_los(p);
        port_lof(p);
        port_lom(p);
      end

      // RECOVERY
      wait_relock("after the port events");
      env.wait_frames(30);
      set_lenient(0);
      set_ais_allowed(0);
      env.wait_frames(30);
      check_defects("end");
      read_events(events);
      $display("RESULT irq_bits_checked %0d irq_status_end %08h", bits_checked, events);
      finish();
    endtask
  endclass

  // TEST SELECTION
  function automatic bit owns();
    string name;
    if (!$value$plusargs("TEST=%s", name)) return 0;
    return name == "irq_events";
  endfunction

  task automatic run(am_tb_env env);
    am_irq_events_test irq_events;
    irq_events = new(env);
    irq_events.run();
  endtask
endpackage
