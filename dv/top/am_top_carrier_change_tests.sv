package am_top_carrier_change_tests;
  import am_pkg::*;
  import am_tb_pkg::*;
  import am_top_tests::*;
  import am_top_amp_tests::*;
  import am_top_probe_tests::*;
  import am_top_restart_tests::*;

  localparam int unsigned CHANGE_SETTLE_FRAMES = 200;  // over 50,000 cycles, and the ODU0 settled
  localparam int unsigned CHANGE_RUN_CYCLES = 160000;  // after the restart on both lines
  localparam int unsigned DATA_CYCLES_LEAST = 60000;
  localparam int unsigned ADDED_SLOTS = 23;
  localparam int unsigned CM_MULTIFRAMES_LEAST = 3;
  localparam int unsigned CLIENT_PPM_SPAN = 80;

  // A CARRIER THAT CHANGES ITS OWN ENTRY UNDER AN UNCHANGED SUB-TRIBUTARY
  // The carrier C is a direct ODU3 on 31 slots that becomes an ODU2 on 8 of
  // them, or an ODU2 on 8 slots that becomes an ODU3 on 31. Its ODU1 S keeps
  // its entry on a carrier slot below 4, and a direct ODU0 D runs beside it.
  // Both lines are looped and both clients send throughout.
  class am_carrier_change_test extends am_sub_restart_test;
    bit grow;

    function new(am_tb_env env, bit grow);
      super.new(env);
      this.grow = grow;
    endfunction

    function real client_ppm();
      return real'($urandom_range(2 * CLIENT_PPM_SPAN)) - real'(CLIENT_PPM_SPAN);
    endfunction

    // The carrier keeps its slots and takes 23 free ones
    function void make_odu3(am_amp_carrier carrier);
      int added[$];
      take_slots(ADDED_SLOTS, added);
      foreach (added[k]) carrier.slots.push_back(added[k]);
      carrier.kind = ODU3;
      carrier.entry.kind = ODU3;
      carrier.entry.slots = carrier.slots;
      foreach (subs[i]) begin
        if (subs[i].carrier != carrier) continue;
        jc.target[subs[i].entry.ctx] = am_tb_amp_geometry::target(subs[i].entry.kind, ODU3);
      end
      $display("RESULT carrier ctx %0d becomes an ODU3 on slots %p", carrier.ctx, carrier.slots);
    endfunction

    task wait_restart(am_restart_track t);
      int frames;
      for (frames = 0; frames < int'(DELIVERY_LIMIT_FRAMES); frames++) begin
        if (t.started[0] && t.started[1]) break;
        env.wait_frames(1);
      end
      $display("RESULT %s ctx%0d restart_frames %0d started line0 %0b line1 %0b", t.name, t.ctx,
               frames, t.started[0], t.started[1]);
    endtask

    function void judge_data_time(am_restart_track t);
      for (int p = 0; p < PORTS; p++) begin
        longint unsigned span;
        span = t.started[p] ? t.last_cycle[p] - t.first_cycle[p] : 0;
        $display("MEASURE top_carrier_change %s line%0d data_cycles %0d words %0d", t.name, p, span,
                 t.words[p]);
        verdict($sformatf("%s_line%0d_data_time", t.name, p), span >= DATA_CYCLES_LEAST,
                $sformatf("ctx %0d judged over %0d cycles in data (at least %0d)", t.ctx, span,
                          DATA_CYCLES_LEAST));
      end
    endfunction

    // The direct ODU0 is held to the strict rules from the measured start on
    function void judge_direct(am_top_context direct, longint unsigned since[am_tb_scoreboard::SINKS]);
      int c;
      bit moving;
      c = direct.ctx;
      moving = 1;
      for (int s = 0; s < am_tb_scoreboard::SINKS; s++) begin
        $display("RESULT direct ctx%0d %s words_since_change %0d lost %0d", c,
                 env.scoreboard.sink_name(s), env.scoreboard.words[s][c] - since[s],
                 env.scoreboard.lost_words[s][c]);
        if (env.scoreboard.words[s][c] == since[s]) moving = 0;
      end
      verdict("direct_odu0", moving && env.scoreboard.ctx_errors[c] == 0 &&
              env.scoreboard.bip_ctx_errors[c] == 0, $sformatf(
              "ctx %0d: %0d byte or order errors, %0d BIP-8 errors, words on every sink %0b", c,
              env.scoreboard.ctx_errors[c], env.scoreboard.bip_ctx_errors[c], moving));
    endfunction

    task run();
      am_amp_carrier carrier;
      am_amp_sub rider;
      am_top_context direct;
      am_restart_track t;
      longint unsigned direct_since[am_tb_scoreboard::SINKS];
      bit [31:0] value;
      env.watchdog_cycles = longint'((CHANGE_SETTLE_FRAMES + 2 * DELIVERY_LIMIT_FRAMES + 1000) *
                                     OTU_BEATS / LINE_RATE) + longint'(CHANGE_RUN_CYCLES);

      // PLAN
      carrier = add_carrier(grow ? ODU2 : ODU3);
      rider = add_sub_on(carrier, ODU1, $urandom_range(3), client_ppm());
      direct = add_direct(ODU0, 1, client_ppm(), 0);
      bring_up_amp(REG_ID, ID_VALUE);
      env.wait_frames(CHANGE_SETTLE_FRAMES);
      begin_measure();
      watch_untouched();

      // SWITCH
      t = sb.follow(rider.entry.ctx, grow ? "rider_of_new_odu3" : "rider_of_new_odu2", 0,
                    carrier.ctx);
      flushed.push_back(t);
      touch_context(t.ctx);
      t.restart_on(!bank);
      arm(t);
      sb.cm_carrier = carrier.ctx;
      if (grow) make_odu3(carrier);
      else make_odu2(carrier);
      read_context_counters(carrier.ctx, carrier_base);
      for (int s = 0; s < am_tb_scoreboard::SINKS; s++) begin
        direct_since[s] = env.scoreboard.words[s][direct.ctx];
      end
      env.reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_INGRESS_OVERFLOW);
      change("carrier_change", null);
      read_context_counters(carrier.ctx, carrier_after);
      for (int k = 0; k < CTX_COUNTERS; k++) begin
        $display("RESULT changed_carrier ctx%0d counter %0d moved %0d", carrier.ctx, k,
                 carrier_after[k] - carrier_base[k]);
      end
      counter_base[carrier.ctx] = carrier_after;
      fork
        watch_jc(t);
      join_none
      wait_restart(t);
      env.wait_cycles(CHANGE_RUN_CYCLES);

      // CHECKS
      judge_restart_lines(t);
      judge_restart_egress(t);
      judge_flushed(t);
      judge_data_time(t);
      judge_counters(t, 1);
      judge_jc(t);
      env.reg_read(REG_IRQ_STATUS, value);
      $display("RESULT irq_status_at_end %08h", value);
      verdict("irq_ingress_overflow", !value[IRQ_INGRESS_OVERFLOW],
              $sformatf("IRQ_STATUS %08h from the table write to the end", value));
      judge_direct(direct, direct_since);
      judge_changed_cm(carrier, t.take_bank, CM_MULTIFRAMES_LEAST);
      $display("RESULT checks %0d failed %0d", checks, failures);
      finish_amp();
    endtask
  endclass

  function automatic bit owns();
    string name;
    if (!$value$plusargs("TEST=%s", name)) return 0;
    return name == "carrier_change" || name == "carrier_change_up";
  endfunction

  task automatic run(am_tb_env env);
    am_carrier_change_test test;
    string name;
    void'($value$plusargs("TEST=%s", name));
    test = new(env, name == "carrier_change_up");
    test.run();
  endtask
endpackage
