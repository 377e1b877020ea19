// Reference model of the protection selectors, one visit at a time.
package snc_model_pkg;

  localparam int CONTEXTS = 80;
  localparam int WTR_RESET = 256_916_400;

  // Request codes and ranks as in the interface
  localparam int NR = 0;
  localparam int DNR = 1;
  localparam int WTR = 2;
  localparam int MS_W = 3;
  localparam int MS_P = 4;
  localparam int SF = 5;
  localparam int FS = 6;
  localparam int SF_P = 7;
  localparam int LO = 8;

  localparam int CMD_CLEAR = 0;
  localparam int CMD_LO = 1;
  localparam int CMD_FS = 2;
  localparam int CMD_MS_P = 3;
  localparam int CMD_MS_W = 4;

  function automatic int rank_of_request(int request);
    return request == MS_W ? MS_P : request;
  endfunction

  function automatic int rank_of_command(int command);
    case (command)
      CMD_LO: return LO;
      CMD_FS: return FS;
      CMD_MS_P, CMD_MS_W: return MS_P;
      default: return NR;
    endcase
  endfunction

  class snc_selector;
    // Registers
    bit sncp;
    int tcm;
    bit revertive;
    int holdoff;
    int wtr;
    int command;

    // State
    int selected;
    int request;
    bit sf[2];
    bit defect[2];
    bit holdoff_running[2];
    int holdoff_count[2];
    int wtr_count;
    int switches;

    function new();
      reset();
    endfunction

    function void reset();
      sncp = 0;
      tcm = 0;
      revertive = 0;
      holdoff = 0;
      wtr = WTR_RESET;
      command = CMD_CLEAR;
      selected = 0;
      request = NR;
      sf = '{0, 0};
      defect = '{0, 0};
      holdoff_running = '{0, 0};
      holdoff_count = '{0, 0};
      wtr_count = 0;
    endfunction

    function bit wtr_running();
      return request == WTR;
    endfunction

    // Register write, word k of the context's configuration half
    function void write(int k, bit [31:0] data);
      case (k)
        0: begin
          sncp = data[0];
          tcm = int'(data[3:1]);
          revertive = data[4];
        end
        1: holdoff = int'(data[23:0]);
        2: wtr = int'(data[29:0]);
        default: write_command(int'(data[2:0]));
      endcase
    endfunction

    function void write_command(int value);
      if (value > CMD_MS_W) return;
      if (value == CMD_CLEAR) begin
        command = CMD_CLEAR;
        return;
      end
      if (rank_of_command(value) < rank_of_request(request)) return;
      if (rank_of_command(value) < rank_of_command(command)) return;
      command = value;
    endfunction

    function bit [31:0] read(int k, bit status_half);
      if (!status_half) begin
        case (k)
          0: return {27'd0, revertive, 3'(tcm), sncp};
          1: return 32'(holdoff);
          2: return 32'(wtr);
          default: return 32'(command);
        endcase
      end
      case (k)
        0: begin
          return {
            20'd0,
            holdoff_running[1],
            holdoff_running[0],
            defect[1],
            defect[0],
            sf[1],
            sf[0],
            wtr_running(),
            selected[0],
            request[3:0]
          };
        end
        1: return wtr_running() ? 32'(wtr_count) : 0;
        default: return 0;
      endcase
    endfunction

    // Pairs of requests present at one visit, recorded as winner * 16 + other
    int pairs_seen[int];

    // One visit: raw defects as sampled, and whether a frame tick is counted
    function void visit(bit tick, bit raw[2]);
      int present  [$];
      int winner;
      int previous;
      for (int p = 0; p < 2; p++) begin
        defect[p] = raw[p];
        if (!raw[p]) begin
          sf[p] = 0;
          holdoff_running[p] = 0;
        end else if (sf[p]) begin
          sf[p] = 1;
        end else if (holdoff == 0) begin
          sf[p] = 1;
          holdoff_running[p] = 0;
        end else if (!holdoff_running[p]) begin
          holdoff_running[p] = 1;
          holdoff_count[p]   = holdoff;
        end else if (tick) begin
          holdoff_count[p]--;
          if (holdoff_count[p] == 0) begin
            holdoff_running[p] = 0;
            sf[p] = 1;
          end
        end
      end

      // Requests present before the drop, for coverage
      if (command == CMD_LO) present.push_back(LO);
      if (sf[1]) present.push_back(SF_P);
      if (command == CMD_FS) present.push_back(FS);
      if (sf[0]) present.push_back(SF);
      if (command == CMD_MS_P) present.push_back(MS_P);
      if (command == CMD_MS_W) present.push_back(MS_W);
      if (revertive && request == WTR) present.push_back(WTR);
      if (present.size() > 0) begin
        winner = present[0];
        foreach (present[i])
        if (i > 0) pairs_seen[rank_of_request(winner)*16+rank_of_request(present[i])] = 1;
      end

      if ((command == CMD_MS_P || command == CMD_MS_W) && (sf[0] || sf[1])) command = CMD_CLEAR;

      previous = selected;
      if (command == CMD_LO) begin
        request  = LO;
        selected = 0;
      end else if (sf[1]) begin
        request  = SF_P;
        selected = 0;
      end else if (command == CMD_FS) begin
        request  = FS;
        selected = 1;
      end else if (sf[0]) begin
        request  = SF;
        selected = 1;
      end else if (command == CMD_MS_P) begin
        request  = MS_P;
        selected = 1;
      end else if (command == CMD_MS_W) begin
        request  = MS_W;
        selected = 0;
      end else if (!revertive) begin
        request = selected ? DNR : NR;
      end else if (request == WTR) begin
        if (tick) wtr_count--;
        if (wtr_count <= 0) begin
          request  = NR;
          selected = 0;
        end
      end else if (request == SF && wtr > 0) begin
        request   = WTR;
        wtr_count = wtr;
        selected  = 1;
      end else begin
        request  = NR;
        selected = 0;
      end
      if (selected != previous) switches++;
    endfunction

    // Raw defect of one port from the defect sources
    function bit raw_defect(bit port_fail, bit context_fail, bit pm_fail, bit [5:0] tcm_fail);
      bit overhead_fail;
      overhead_fail = pm_fail;
      if (sncp) overhead_fail = (tcm >= 1 && tcm <= 6) ? tcm_fail[tcm-1] : 0;
      return port_fail || context_fail || overhead_fail;
    endfunction
  endclass

endpackage
