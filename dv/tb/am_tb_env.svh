// REGISTER ADDRESSES
localparam bit [15:0] REG_ID = 16'h0000;
localparam bit [15:0] REG_VERSION = 16'h0004;
localparam bit [15:0] REG_CTRL = 16'h0008;
localparam bit [15:0] REG_IRQ_STATUS = 16'h0010;
localparam bit [15:0] REG_TABLE_CTRL = 16'h0020;
localparam bit [15:0] REG_SNC_COMMAND = 16'h600C;  // + 16 per context
localparam bit [15:0] REG_CTX_SF = 16'h0050;
localparam bit [15:0] REG_PORT_BASE = 16'h0400;
localparam bit [15:0] REG_PORT_STRIDE = 16'h0200;
localparam bit [15:0] REG_LRX_STATUS = 16'h0000;
localparam bit [15:0] REG_LRX_LOF_FRAMES = 16'h0004;
localparam bit [15:0] REG_LRX_LOM_FRAMES = 16'h0008;
localparam bit [15:0] REG_LRX_LOS_CYCLES = 16'h000C;
localparam bit [15:0] REG_OHM_STATUS = 16'h0020;
localparam bit [15:0] REG_COUNTER_LIVE = 16'h0180;
localparam bit [15:0] REG_SLOT_BASE = 16'h1000;
localparam bit [15:0] REG_CONTEXT_BASE = 16'h2000;
localparam int unsigned COUNTER_FEC_BYTES = 0;
localparam int unsigned COUNTER_FEC_UNCORRECTABLE = 3;
localparam int unsigned COUNTER_SM_BIP = 4;
localparam int unsigned COUNTER_PM_BIP = 6;
localparam int unsigned COUNTER_OOF = 22;
localparam int unsigned COUNTER_JC = 23;
localparam bit [31:0] ID_VALUE = 32'h414D_5850;
localparam bit [31:0] VERSION_VALUE = 32'h0001_0000;

// OTU4 beats per clk cycle (436.75 M beats/s at 450 MHz)
localparam real LINE_RATE = 436.75 / 450.0;

// Skew between the two receive paths on top of the channel delays: the two
// transmit skew FIFOs and the receive alignment, in cycles
localparam int unsigned PORT_SKEW_CYCLES = 64;

// Receive path from the line to the egress buffer, generously: framer, two
// rows of decoder delay, demapper delay line and AMP demux
localparam int unsigned RX_PATH_CYCLES = 4000;
localparam int unsigned SWITCH_NOTE_LIMIT = 40;

// TOP-LEVEL ENVIRONMENT
class am_tb_env;
  virtual am_line_if line_vif[PORTS];
  virtual am_axis_if ing_vif;
  virtual am_axis_if egr_vif;
  virtual am_ctl_if ctl_vif;
  am_tb_axil axil;
  am_tb_tables tables;
  am_tb_scoreboard scoreboard;
  am_tb_line_monitor monitor[PORTS];
  am_tb_tx_gearbox tx_gearbox[PORTS];
  am_tb_channel channel[PORTS];
  am_tb_rx_gearbox rx_gearbox[PORTS];
  am_tb_ingress ingress;
  am_tb_sink sink;
  am_tb_pace_meter pace_meter;
  am_tb_client clients[CONTEXTS];
  bit active[CONTEXTS];
  bit starve_check[PORTS];
  longint unsigned cycle_count;
  longint unsigned watchdog_cycles;
  longint unsigned tx_beats[PORTS];
  longint unsigned tx_starved[PORTS];
  longint unsigned egress_words;
  longint unsigned egress_count[CONTEXTS];
  int unsigned reset_accept_errors;
  int unsigned reset_cycles;
  int unsigned fill_max[2][CONTEXTS];
  bit fill_watch[CONTEXTS];  // fill may only move by its own traffic
  int unsigned fill_last[2][CONTEXTS];
  int unsigned fill_step_max[2][CONTEXTS];
  int unsigned fill_step_limit;
  bit [CONTEXTS-1:0] sel_last;
  bit [PORTS-1:0] port_sf_last;
  bit sel_known;
  bit track_switches;  // selector moves bound the egress of the moved context
  int unsigned switch_notes;

  function new(virtual am_line_if line0, virtual am_line_if line1, virtual am_axis_if ing,
               virtual am_axis_if egr, virtual am_axil_if axil_vif, virtual am_ctl_if ctl);
    line_vif[0] = line0;
    line_vif[1] = line1;
    ing_vif = ing;
    egr_vif = egr;
    ctl_vif = ctl;
    axil = new(axil_vif);
    tables = new();
    scoreboard = new();
    ingress = new();
    sink = new();
    pace_meter = new();
    for (int p = 0; p < PORTS; p++) begin
      monitor[p] = new(p, tables, scoreboard);
      tx_gearbox[p] = new(LINE_RATE);
      channel[p] = new($urandom_range(60, 20));
      rx_gearbox[p] = new($urandom_range(WORD_BITS - 1));
      starve_check[p] = 0;
      tx_beats[p] = 0;
      tx_starved[p] = 0;
    end
    foreach (clients[c]) begin
      clients[c] = null;
      active[c] = 0;
      fill_max[0][c] = 0;
      fill_max[1][c] = 0;
      fill_watch[c] = 0;
      fill_last[0][c] = 0;
      fill_last[1][c] = 0;
      fill_step_max[0][c] = 0;
      fill_step_max[1][c] = 0;
      egress_count[c] = 0;
    end
    fill_step_limit = 0;
    sel_last = '0;
    port_sf_last = '0;
    sel_known = 0;
    track_switches = 0;
    switch_notes = 0;
    cycle_count = 0;
    watchdog_cycles = 2_000_000;
    egress_words = 0;
    reset_accept_errors = 0;
    reset_cycles = 0;
  endfunction

  // Pins start from known values before the first edge
  function void start();
    axil.idle();
    ctl_vif.rst_n   <= 1'b0;
    ctl_vif.pm_tick <= 1'b0;
    ing_vif.tvalid  <= 1'b0;
    ing_vif.tdata   <= '0;
    ing_vif.tdest   <= '0;
    ing_vif.tuser   <= 1'b0;
    egr_vif.tready  <= 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      line_vif[p].tx_ready <= 1'b0;
      line_vif[p].rx_valid <= 1'b0;
      line_vif[p].rx_data  <= '0;
    end
  endfunction

  // A nominal Cm of 0 takes the kind's own
  function am_tb_client add_client(int unsigned ctx, am_odu_kind_e kind, real ppm,
                                   bit [31:0] nominal = 0);
    am_tb_lo_stream stream;
    real rate;
    stream = new(ctx);
    if (nominal == 0) nominal = am_tb_line_code::cm_nominal(kind);
    rate = am_tb_client::rate_for(nominal, ppm, LINE_RATE);
    clients[ctx] = new(stream, rate);
    active[ctx] = 1;
    ingress.add(clients[ctx]);
    scoreboard.add_stream(stream, 1);
    return clients[ctx];
  endfunction

  // Called at every rising edge, before the design's flops move
  function void cycle();
    bit reset_off;
    bit taken;
    logic [WORD_BITS-1:0] data;
    bit valid;
    cycle_count++;
    if (cycle_count > watchdog_cycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", watchdog_cycles);
    end
    reset_off = ctl_vif.rst_n;

    // RESET BEHAVIOUR
    // The check starts on the third cycle of reset. From random initial state
    // rst_n may start low without an edge, so flops only reset at the first clock.
    reset_cycles = reset_off ? 0 : reset_cycles + 1;
    if (reset_cycles > 2 && (ing_vif.tready || axil.vif.awready || axil.vif.wready ||
                             axil.vif.arready || line_vif[0].tx_valid || line_vif[1].tx_valid)) begin
      reset_accept_errors++;
      if (reset_accept_errors == 1) begin
        $display(
            "ERROR %0t: active during reset (ing_tready %0b aw %0b w %0b ar %0b tx valid %0b%0b)",
            $time, ing_vif.tready, axil.vif.awready, axil.vif.wready, axil.vif.arready,
            line_vif[1].tx_valid, line_vif[0].tx_valid);
      end
    end

    // LINE PORTS
    for (int p = 0; p < PORTS; p++) begin
      if (line_vif[p].tx_valid && line_vif[p].tx_ready) begin
        monitor[p].push(line_vif[p].tx_data);
        channel[p].push(line_vif[p].tx_data, cycle_count);
        tx_beats[p]++;
      end else if (line_vif[p].tx_ready && starve_check[p] && reset_off) begin
        tx_starved[p]++;
      end
      line_vif[p].tx_ready <= tx_gearbox[p].next_ready();
      valid = rx_gearbox[p].step(channel[p], cycle_count, LINE_RATE, data);
      line_vif[p].rx_valid <= valid;
      line_vif[p].rx_data  <= data;
    end

    // INGRESS
    taken = ing_vif.tvalid && ing_vif.tready;
    ingress.step(taken);
    ing_vif.tvalid <= ingress.offer_valid;
    if (ingress.offer_valid) begin
      ing_vif.tdata <= ingress.offer_data;
      ing_vif.tdest <= CTX_W'(ingress.offer_ctx());
      ing_vif.tuser <= ingress.offer_sof;
    end

    // EGRESS
    if (egr_vif.tvalid && egr_vif.tready && reset_off) begin
      egress_words++;
      egress_count[egr_vif.tdest]++;
      pace_meter.word(int'(egr_vif.tdest), egress_count[egr_vif.tdest], cycle_count);
      scoreboard.check_word(am_tb_scoreboard::EGRESS, egr_vif.tdest, egr_vif.tdata, 1,
                            egr_vif.tuser, cycle_count);
    end
    egr_vif.tready <= sink.next_ready();

    // SELECTOR MOVES
    if (ctl_vif.snc_probe_valid === 1'b1 && reset_off && track_switches) begin
      if (sel_known) begin
        for (int c = 0; c < CONTEXTS; c++) begin
          if (ctl_vif.sel_port[c] !== sel_last[c] && scoreboard.streams[c] != null) begin
            selector_moved(c, int'(ctl_vif.sel_port[c]));
          end
        end
      end
      if (sel_known && ctl_vif.port_sf != port_sf_last) begin
        $display("NOTE %0t: cycle %0d port server failure %02b", $time, cycle_count,
                 ctl_vif.port_sf);
      end
      port_sf_last = ctl_vif.port_sf;
      sel_last = ctl_vif.sel_port;
      sel_known = 1;
    end else begin
      sel_known = 0;
    end

    // BUFFER ISOLATION
    if (ctl_vif.probe_valid && reset_off) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (ctl_vif.ing_fill[c] > fill_max[0][c]) fill_max[0][c] = ctl_vif.ing_fill[c];
        if (ctl_vif.egr_fill[c] > fill_max[1][c]) fill_max[1][c] = ctl_vif.egr_fill[c];
        if (!active[c] && (ctl_vif.ing_fill[c] != 0 || ctl_vif.egr_fill[c] != 0)) begin
          scoreboard.fill_errors++;
          scoreboard.error($sformatf(
                           "fill of idle ctx %0d moved (ingress %0d, egress %0d)",
                           c,
                           ctl_vif.ing_fill[c],
                           ctl_vif.egr_fill[c]
                           ));
        end
        if (fill_watch[c]) watch_fill(c);
      end
    end
  endfunction

  // Bounds of the egress resume after a switch of context c to new_port. The
  // flush loses at most what the egress buffer can hold (20 words per slot and
  // 67 pool words), and the two copies differ by the words sent in the skew
  // of the two receive paths. GMP places a context's words in its slots,
  // one in every 80 payload words per slot, so a span of k cycles carries at
  // most slots * (k / 80 + 2) of them.
  function void selector_moved(int c, int new_port);
    int unsigned slots;
    int unsigned skew_cycles;
    int unsigned skew_words;
    int unsigned path_words;
    int unsigned flushed;
    int unsigned line_next;
    int unsigned low;
    int unsigned high;
    bit [31:0] nominal;
    nominal = tables.contexts[0][c].cm_nominal;
    if (tables.contexts[1][c].cm_nominal > nominal) nominal = tables.contexts[1][c].cm_nominal;
    slots = (int'(nominal >> 16) + PAYLOAD_WORDS - 1) / PAYLOAD_WORDS;
    if (slots == 0) slots = 1;
    skew_cycles = PORT_SKEW_CYCLES;
    skew_cycles += (channel[0].delay > channel[1].delay) ? channel[0].delay - channel[1].delay :
        channel[1].delay - channel[0].delay;
    skew_words = slots * (skew_cycles / SLOTS + 2);
    flushed = 20 * slots + 67;

    // The first word of a context that had none yet is the new port's next
    // word, which lies a receive path behind what the line monitor has seen
    // (the monitor demaps a whole frame at a time, so it can lag a frame)
    path_words = slots * ((channel[new_port].delay + RX_PATH_CYCLES) / SLOTS + 2);
    if (scoreboard.words[new_port][c] != 0) begin
      line_next = scoreboard.next_seq[new_port][c];
      low = (line_next > path_words) ? line_next - path_words : 0;
      high = line_next + slots * (PAYLOAD_WORDS / SLOTS + 2);
    end else begin
      low  = 0;
      high = (scoreboard.streams[c] != null) ? scoreboard.streams[c].next_seq : 0;
    end
    scoreboard.selector_moved(c, flushed + skew_words, skew_words, low, high);
    switch_notes++;
    if (switch_notes <= SWITCH_NOTE_LIMIT)
      $display(
          "NOTE %0t: ctx %0d selects port %0d (egress at seq %0d, resume within %0d ahead and %0d behind)",
          $time,
          c,
          new_port,
          scoreboard.next_seq[am_tb_scoreboard::EGRESS][c],
          flushed + skew_words,
          skew_words
      );
  endfunction

  // A flush or recenter shows as a step larger than the context's own
  // writes and reads can make in one cycle
  function void watch_fill(int c);
    int unsigned now  [2];
    int unsigned step;
    now[0] = ctl_vif.ing_fill[c];
    now[1] = ctl_vif.egr_fill[c];
    for (int b = 0; b < 2; b++) begin
      step = (now[b] > fill_last[b][c]) ? now[b] - fill_last[b][c] : fill_last[b][c] - now[b];
      fill_last[b][c] = now[b];
      if (step > fill_step_max[b][c]) fill_step_max[b][c] = step;
      if (fill_step_limit != 0 && step > fill_step_limit) begin
        scoreboard.fill_errors++;
        scoreboard.error($sformatf(
                         "%s fill of ctx %0d stepped by %0d to %0d",
                         (b == 0) ? "ingress" : "egress",
                         c,
                         step,
                         now[b]
                         ));
      end
    end
  endfunction

  function void watch_fill_start(int c);
    fill_last[0][c] = ctl_vif.ing_fill[c];
    fill_last[1][c] = ctl_vif.egr_fill[c];
    fill_watch[c]   = 1;
  endfunction

  // REGISTER ACCESS
  task reg_write(bit [15:0] address, bit [31:0] data);
    bit [1:0] resp;
    axil.write(address, data, resp);
    if (resp != 2'b00) scoreboard.error($sformatf("write %04h: response %0d", address, resp));
  endtask

  task reg_read(bit [15:0] address, output bit [31:0] data);
    bit [1:0] resp;
    axil.read(address, data, resp);
    if (resp != 2'b00) scoreboard.error($sformatf("read %04h: response %0d", address, resp));
  endtask

  function bit [15:0] port_reg(int port, bit [15:0] offset);
    return REG_PORT_BASE + REG_PORT_STRIDE * 16'(port) + offset;
  endfunction

  task wait_cycles(int unsigned count);
    repeat (count) @(posedge ctl_vif.clk);
  endtask

  task wait_frames(int unsigned count);
    wait_cycles(int'(count * OTU_BEATS / LINE_RATE));
  endtask

  // Reset held for some cycles; a register read is offered in the first
  // cycle after rst_n rises and must return its reset value
  task reset_dut(int unsigned cycles, bit [15:0] address, bit [31:0] expected);
    bit [31:0] data;
    bit [ 1:0] resp;
    ctl_vif.rst_n <= 1'b0;
    axil.idle();
    for (int p = 0; p < PORTS; p++) begin
      starve_check[p] = 0;
      monitor[p].restart();
    end
    scoreboard.resync_all();
    tables.clear();
    wait_cycles(cycles);
    ctl_vif.rst_n <= 1'b1;
    axil.read(address, data, resp);
    if (data != expected || resp != 2'b00) begin
      scoreboard.error($sformatf(
                       "first read after reset of %04h: %08h resp %0d, expected %08h",
                       address,
                       data,
                       resp,
                       expected
                       ));
    end
  endtask

  task pulse_pm_tick();
    ctl_vif.pm_tick <= 1'b1;
    @(posedge ctl_vif.clk);
    ctl_vif.pm_tick <= 1'b0;
  endtask

  function void report();
    for (int p = 0; p < PORTS; p++) begin
      monitor[p].report($sformatf("line%0d", p));
      $display("RESULT line%0d_tx_beats %0d", p, tx_beats[p]);
      $display("RESULT line%0d_tx_starved_beats %0d", p, tx_starved[p]);
    end
    $display("RESULT egress_words %0d", egress_words);
    $display("RESULT cycles %0d", cycle_count);
  endfunction
endclass
