// CLIENT MAPPER
// Words fall due at the client's own rate. A hold keeps them back while the
// credit keeps growing, so the words come out as a burst afterwards.
class am_tb_client;
  am_tb_lo_stream stream;
  real words_per_cycle;
  real credit;
  int unsigned pending;
  int unsigned hold_cycles;
  bit running;

  function new(am_tb_lo_stream stream, real words_per_cycle);
    this.stream = stream;
    this.words_per_cycle = words_per_cycle;
    credit = 0.0;
    pending = 0;
    hold_cycles = 0;
    running = 0;
  endfunction

  // Words per cycle of a client at an offset from its nominal Cm (UQ16.16)
  static function real rate_for(bit [31:0] nominal, real ppm, real beats_per_cycle);
    return nominal / 65536.0 * beats_per_cycle / (MF_FRAMES * OTU_BEATS) * (1.0 + ppm * 1.0e-6);
  endfunction

  function void tick();
    if (!running) return;
    credit += words_per_cycle;
    if (credit >= 1.0) begin
      credit -= 1.0;
      pending++;
    end
    if (hold_cycles > 0) hold_cycles--;
  endfunction

  function bit ready_to_send();
    return running && pending > 0 && hold_cycles == 0;
  endfunction
endclass

// INGRESS STREAM DRIVER
class am_tb_ingress;
  am_tb_client clients[$];
  int unsigned next_client;
  bit offer_valid;
  int unsigned offer_client;
  logic [WORD_BITS-1:0] offer_data;
  bit offer_sof;
  int unsigned accepted[CONTEXTS];

  function new();
    next_client = 0;
    offer_valid = 0;
    foreach (accepted[c]) accepted[c] = 0;
  endfunction

  function void add(am_tb_client client);
    clients.push_back(client);
  endfunction

  // Call once per cycle with the handshake seen at this edge
  function void step(bit taken);
    if (taken) begin
      // A client may use a number above the contexts, which the block drops
      if (clients[offer_client].stream.ctx < CONTEXTS) accepted[clients[offer_client].stream.ctx]++;
      clients[offer_client].pending--;
      offer_valid = 0;
    end
    foreach (clients[i]) clients[i].tick();
    if (offer_valid || clients.size() == 0) return;
    for (int i = 0; i < clients.size(); i++) begin
      int unsigned k;
      k = (next_client + i) % clients.size();
      if (clients[k].ready_to_send()) begin
        offer_client = k;
        offer_sof = (clients[k].stream.next_seq % ODU_WORDS) == 0;
        offer_data = clients[k].stream.generate_next();
        offer_valid = 1;
        next_client = (k + 1) % clients.size();
        break;
      end
    end
  endfunction

  function int unsigned offer_ctx();
    return clients[offer_client].stream.ctx;
  endfunction
endclass

// ODU SWITCH SINK
class am_tb_sink;
  int unsigned stall_percent;
  int unsigned burst_percent_x10;
  int unsigned burst_cycles;
  int unsigned stall_left;

  function new(int unsigned stall_percent = 5);
    this.stall_percent = stall_percent;
    burst_percent_x10 = 1;
    burst_cycles = 200;
    stall_left = 0;
  endfunction

  function bit next_ready();
    if (stall_left > 0) begin
      stall_left--;
      return 0;
    end
    if ($urandom_range(999) < burst_percent_x10) begin
      stall_left = $urandom_range(burst_cycles, 1);
      return 0;
    end
    return $urandom_range(99) >= stall_percent;
  endfunction
endclass

// TRANSMIT GEARBOX
// Ready follows a fractional accumulator at the OTU4 beat rate, so both ports
// stay frequency-locked as the line requires.
class am_tb_tx_gearbox;
  real rate;
  real phase;
  int unsigned stall_left;

  function new(real rate);
    this.rate = rate;
    phase = $urandom_range(999) / 1000.0;
    stall_left = 0;
  endfunction

  function bit next_ready();
    if (stall_left > 0) begin
      stall_left--;
      return 0;
    end
    phase += rate;
    if (phase >= 1.0) begin
      phase -= 1.0;
      return 1;
    end
    return 0;
  endfunction
endclass

// CHANNEL
class am_tb_channel;
  logic [WORD_BITS-1:0] words[$];
  longint unsigned stamps[$];
  int unsigned delay;
  int unsigned bit_errors_pending;
  int unsigned burst_bytes_pending;
  int unsigned bit_errors_injected;
  int unsigned burst_bytes_injected;

  function new(int unsigned delay);
    this.delay = delay;
    bit_errors_pending = 0;
    burst_bytes_pending = 0;
    bit_errors_injected = 0;
    burst_bytes_injected = 0;
  endfunction

  virtual function void push(logic [WORD_BITS-1:0] data, longint unsigned now);
    if (bit_errors_pending > 0) begin
      data[$urandom_range(WORD_BITS-1)] ^= 1'b1;
      bit_errors_pending--;
      bit_errors_injected++;
    end
    if (burst_bytes_pending > 0) begin
      int unsigned first;
      first = $urandom_range(WORD_BYTES - 1);
      for (int k = first; k < WORD_BYTES && burst_bytes_pending > 0; k++) begin
        data[WORD_BITS-1-8*k-:8] = ~data[WORD_BITS-1-8*k-:8];
        burst_bytes_pending--;
        burst_bytes_injected++;
      end
    end
    words.push_back(data);
    stamps.push_back(now);
  endfunction

  function bit available(longint unsigned now);
    return words.size() > 0 && stamps[0] + delay <= now;
  endfunction

  function logic [WORD_BITS-1:0] pop();
    void'(stamps.pop_front());
    return words.pop_front();
  endfunction

  function void flush();
    words.delete();
    stamps.delete();
  endfunction
endclass

// RECEIVE GEARBOX
// A bit buffer between the channel and the port. The start offset and slips
// move the frame against the 256-bit word.
class am_tb_rx_gearbox;
  logic [3*WORD_BITS-1:0] bits;
  int unsigned count;
  int unsigned offset;
  bit offset_pending;
  am_tb_link_e link;
  int unsigned valid_permille;
  real garbage_phase;

  function new(int unsigned offset);
    restart(offset);
    link = LINK_CLEAN;
    valid_permille = 990;
    garbage_phase = 0.0;
  endfunction

  function void restart(int unsigned offset);
    bits = '0;
    count = 0;
    this.offset = offset;
    offset_pending = 1;
  endfunction

  // Positive drops bits, negative repeats a zero bit
  function void slip(int amount);
    if (amount > 0) begin
      if (count < amount) return;
      bits = bits << amount;
      count -= amount;
    end else begin
      bits = {1'b0, bits[3*WORD_BITS-1:1]};
      count++;
    end
  endfunction

  function bit step(am_tb_channel channel, longint unsigned now, real garbage_rate,
                    output logic [WORD_BITS-1:0] data);
    data = '0;
    case (link)
      LINK_LOS: begin
        channel.flush();
        return 0;
      end
      LINK_GARBAGE: begin
        channel.flush();
        garbage_phase += garbage_rate;
        if (garbage_phase < 1.0) return 0;
        garbage_phase -= 1.0;
        for (int k = 0; k < WORD_BITS / 32; k++) data[32*k+:32] = $urandom();
        return 1;
      end
      default: begin
        if (count < 2 * WORD_BITS && channel.available(now)) begin
          bits[3*WORD_BITS-1-count-:WORD_BITS] = channel.pop();
          count += WORD_BITS;
          if (offset_pending) begin
            bits = bits << offset;
            count -= offset;
            offset_pending = 0;
          end
        end
        if (count < WORD_BITS || $urandom_range(999) >= valid_permille) return 0;
        data = bits[3*WORD_BITS-1-:WORD_BITS];
        bits = bits << WORD_BITS;
        count -= WORD_BITS;
        return 1;
      end
    endcase
  endfunction
endclass
