// Next state of one protection selector at its visit.
module am_snc_eval
  import am_pkg::*;
(
    input  logic                                                 tick,
    input  logic          [        PORTS-1:0]                    defect,
    input  am_snc_state_t                                        state,
    input  logic          [        PORTS-1:0][SNC_HOLDOFF_W-1:0] holdoff_left,
    input  logic          [    SNC_WTR_W-1:0]                    wtr_left,
    input  am_snc_cmd_e                                          command,
    input  logic                                                 revertive,
    input  logic          [SNC_HOLDOFF_W-1:0]                    holdoff,
    input  logic          [    SNC_WTR_W-1:0]                    wtr,
    output am_snc_state_t                                        state_next,
    output logic          [        PORTS-1:0][SNC_HOLDOFF_W-1:0] holdoff_left_next,
    output logic          [    SNC_WTR_W-1:0]                    wtr_left_next,
    output logic                                                 drop,
    output logic                                                 switched
);

  // HOLD-OFF AND SIGNAL FAIL
  logic [PORTS-1:0] sf;
  logic [PORTS-1:0] holdoff_run;
  logic [PORTS-1:0] holdoff_expired;

  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      sf[p] = 1'b0;
      holdoff_run[p] = 1'b0;
      holdoff_left_next[p] = holdoff_left[p];
      holdoff_expired[p] = tick && holdoff_left[p] <= SNC_HOLDOFF_W'(1'b1);
      if (!defect[p]) begin
        holdoff_left_next[p] = '0;
      end else if (state.sf[p] || holdoff == '0) begin
        sf[p] = 1'b1;
      end else if (!state.holdoff_run[p]) begin
        holdoff_run[p] = 1'b1;
        holdoff_left_next[p] = holdoff;
      end else if (holdoff_expired[p]) begin
        sf[p] = 1'b1;
        holdoff_left_next[p] = '0;
      end else begin
        holdoff_run[p] = 1'b1;
        if (tick) begin
          holdoff_left_next[p] = holdoff_left[p] - SNC_HOLDOFF_W'(1'b1);
        end
      end
    end
  end

  // COMMAND DROP
  // A manual switch gives way to signal fail on either port and is not resumed.
  am_snc_cmd_e command_kept;

  assign drop = (command == SNC_CMD_MS_P || command == SNC_CMD_MS_W) && sf != '0;
  assign command_kept = drop ? SNC_CMD_CLEAR : command;

  // REQUEST
  logic wtr_expired;
  logic sel;
  am_snc_req_e req;

  assign wtr_expired = tick && wtr_left <= SNC_WTR_W'(1'b1);

  always_comb begin
    sel = state.sel;
    req = SNC_REQ_NR;
    wtr_left_next = '0;
    if (command_kept == SNC_CMD_LO) begin
      req = SNC_REQ_LO;
      sel = 1'b0;
    end else if (sf[1]) begin
      req = SNC_REQ_SF_P;
      sel = 1'b0;
    end else if (command_kept == SNC_CMD_FS) begin
      req = SNC_REQ_FS;
      sel = 1'b1;
    end else if (sf[0]) begin
      req = SNC_REQ_SF;
      sel = 1'b1;
    end else if (command_kept == SNC_CMD_MS_P) begin
      req = SNC_REQ_MS_P;
      sel = 1'b1;
    end else if (command_kept == SNC_CMD_MS_W) begin
      req = SNC_REQ_MS_W;
      sel = 1'b0;
    end else if (!revertive) begin
      req = state.sel ? SNC_REQ_DNR : SNC_REQ_NR;
    end else if (state.req == SNC_REQ_WTR && !wtr_expired) begin
      req = SNC_REQ_WTR;
      sel = 1'b1;
      wtr_left_next = tick ? wtr_left - SNC_WTR_W'(1'b1) : wtr_left;
    end else if (state.req == SNC_REQ_SF && wtr != '0) begin
      req = SNC_REQ_WTR;
      sel = 1'b1;
      wtr_left_next = wtr;
    end else begin
      sel = 1'b0;
    end
  end

  // NEXT STATE
  assign state_next = '{sel: sel, req: req, sf: sf, defect: defect, holdoff_run: holdoff_run};
  assign switched   = sel != state.sel;

endmodule
