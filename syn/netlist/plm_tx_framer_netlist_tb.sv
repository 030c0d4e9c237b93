// Transmit framer netlist testbench

`timescale 1ns / 1ps

module plm_tx_framer_netlist_tb;

  import plm_pkg::*;

  localparam int unsigned Lanes = PLM_TX_ROW_LANES;
  localparam int unsigned RowBits = $bits(plm_tx_row_t);
  localparam int unsigned TailCycles = PLM_WORDS + 20;
  localparam int unsigned TraceWords = PLM_W / 32;
  localparam int unsigned SlowTrafficEnd = 600;
  localparam int unsigned MediumTrafficEnd = 1500;

  // TX_INJECT fields
  localparam int unsigned InjectColLsb = 9;
  localparam int unsigned InjectArmBit = 31;

  localparam int unsigned REQ_NONE = 0;
  localparam int unsigned REQ_CODE_NEXT = 1;
  localparam int unsigned REQ_SWITCH_AT = 2;
  localparam int unsigned REQ_INJECT = 3;

  logic                             clk;
  logic                             rst_n;
  logic                             tvalid;
  logic         [        PLM_W-1:0] tdata;
  logic                             tready;
  plm_tx_req_t                      req;
  plm_code_e                        staged_code;
  plm_tx_stat_t                     stat;
  logic         [Lanes*RowBits-1:0] row_flat;
  plm_tx_row_t                      row0;
  plm_tx_row_t                      row1;

  plm_tx_framer dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .client_tvalid_i(tvalid),
      .client_tdata_i (tdata),
      .client_tready_o(tready),
      .req_i          (req),
      .code_init_i    (staged_code),
      .stat_o         (stat),
      .row_o          (row_flat)
  );

  // Split the lanes, lane 0 is placed in the upper bits of the flattened array
  assign row0 = row_flat[RowBits+:RowBits];
  assign row1 = row_flat[0+:RowBits];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int                 random_state;

  int unsigned        frames;
  int unsigned        seed;
  int unsigned        code_init;
  int unsigned        reset_at;
  int unsigned        reset_length;
  int unsigned        reset_left;
  int unsigned        cycles;
  int unsigned        local_cycle;
  int                 trace;
  int unsigned        errors;
  int unsigned        accepted;
  int unsigned        idle_unknown;
  bit                 holding;
  int unsigned        kind;
  logic        [31:0] value;

  function automatic int unsigned next_random();
    return $random(random_state);
  endfunction

  function automatic logic [31:0] inject_value(int unsigned row, int unsigned col, bit arm);
    return (32'(arm) << InjectArmBit) | (32'(col) << InjectColLsb) | 32'(row);
  endfunction

  // Scripted register writes, by cycle after the reset ends
  task automatic request_at(input int unsigned cycle, output int unsigned kind,
                            output logic [31:0] value);
    kind  = REQ_NONE;
    value = '0;
    case (cycle)
      100: kind = REQ_CODE_NEXT;
      130: begin
        kind  = REQ_INJECT;
        value = inject_value(3, 7, 1'b1);
      end
      140: begin
        kind  = REQ_INJECT;
        value = inject_value(PLM_N, 0, 1'b1);
      end
      150: begin
        kind  = REQ_INJECT;
        value = inject_value(0, PLM_N, 1'b1);
      end
      200: begin
        kind  = REQ_SWITCH_AT;
        value = 16;
      end
      210: begin
        kind  = REQ_SWITCH_AT;
        value = 1025;
      end
      450: begin
        kind  = REQ_SWITCH_AT;
        value = 17;
      end
      452: begin
        kind  = REQ_SWITCH_AT;
        value = 18;
      end
      480: begin
        kind  = REQ_SWITCH_AT;
        value = 30;
      end
      900: begin
        kind  = REQ_INJECT;
        value = inject_value(100, 300, 1'b1);
      end
      905: begin
        kind  = REQ_INJECT;
        value = inject_value(101, PLM_N - 1, 1'b1);
      end
      1355: begin
        kind  = REQ_INJECT;
        value = inject_value(PLM_N - 1, PLM_INFO_T3 - 1, 1'b1);
      end
      1360: begin
        kind  = REQ_INJECT;
        value = inject_value(5, 5, 1'b0);
      end
      1810: begin
        kind  = REQ_INJECT;
        value = inject_value(1, 0, 1'b1);
      end
      2250: begin
        kind  = REQ_INJECT;
        value = inject_value(PLM_N - 1, PLM_N - 1, 1'b1);
      end
      8100: begin
        kind  = REQ_SWITCH_AT;
        value = 35;
      end
      8110: begin
        kind  = REQ_SWITCH_AT;
        value = 40;
      end
      default: ;
    endcase
  endtask

  // Pick the client offer for one cycle
  function automatic bit offer(int unsigned cycle);
    int unsigned chance;
    if (cycle < SlowTrafficEnd) chance = 50;
    else if (cycle < MediumTrafficEnd) chance = 90;
    else chance = 100;
    return (next_random() % 100) < chance;
  endfunction

  // Write one lane in the trace format of the unit test
  // The fields of an idle lane are written as zeros, because flops that are not reset are still
  // unknown in the netlist while the checker judges only the valid bit of such a lane.
  task automatic trace_lane(input int handle, input plm_tx_row_t lane, input int unsigned cycle);
    if (lane.valid === 1'b0) begin
      if (^lane === 1'bx) idle_unknown++;
      $fwrite(handle, " L 0 0 0 0 0 0 0");
    end else begin
      if (^lane === 1'bx) begin
        if (errors < 20) $display("ERROR: unknown value in a valid lane at cycle %0d", cycle);
        errors++;
      end
      $fwrite(handle, " L %0d %0d %0d %0d %0d %0d %h", lane.valid, lane.first, lane.row, lane.code,
              lane.flip, lane.flip_col, lane.bits);
    end
  endtask

  initial begin
    if (!$value$plusargs("frames=%d", frames)) frames = 21;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("code_init=%d", code_init)) code_init = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("reset_length=%d", reset_length)) reset_length = 0;
    random_state = seed;
    cycles = frames * PLM_WORDS + TailCycles + reset_length;
    errors = 0;
    accepted = 0;
    idle_unknown = 0;
    holding = 1'b0;
    reset_left = 0;
    local_cycle = 0;

    rst_n = 1'b0;
    tvalid = 1'b0;
    tdata = '0;
    req = '0;
    staged_code = plm_code_e'(code_init);
    req.code_next = staged_code;

    trace = $fopen("trace.txt", "w");
    if (trace == 0) $fatal(1, "cannot open trace.txt");
    $fdisplay(trace, "code_init %0d frames %0d reset_at %0d reset_length %0d", code_init, frames,
              reset_at, reset_length);
    $display("tx_framer: code_init %0d, %0d frames, %0d cycles, reset at %0d", code_init, frames,
             cycles, reset_at);

    // Check the ports in reset
    repeat (4) @(posedge clk);
    @(negedge clk);
    tvalid = 1'b1;
    #1;
    if (tready !== 1'b0 || row0.valid !== 1'b0 || row1.valid !== 1'b0) begin
      $display("ERROR: tready or a row lane is active in reset");
      errors++;
    end

    // Run one cycle per loop, driving at the falling edge
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      // Hold the transmitter in reset and stage the other code meanwhile
      if (reset_length != 0 && cycle == reset_at) begin
        rst_n = 1'b0;
        reset_left = reset_length;
        staged_code = plm_code_e'(!code_init);
        $display("tx_framer: reset at cycle %0d for %0d cycles", cycle, reset_length);
      end else if (!rst_n && reset_left == 0) begin
        rst_n = 1'b1;
        local_cycle = 0;
      end

      if (!holding) begin
        tvalid = offer(cycle);
        for (int word = 0; word < TraceWords; word++) tdata[32*word+:32] = next_random();
      end

      request_at(cycle, kind, value);
      if (!rst_n) kind = REQ_NONE;
      req = '0;
      if (kind == REQ_CODE_NEXT) staged_code = plm_code_e'(!code_init);
      req.code_next = staged_code;
      req.code_next_wr = kind == REQ_CODE_NEXT;
      req.switch_at_wr = kind == REQ_SWITCH_AT;
      req.inject_wr = kind == REQ_INJECT;
      req.wdata = value;

      #1;
      if (^{tready, stat, row0.valid, row1.valid} === 1'bx) begin
        if (errors < 20) $display("ERROR: unknown ready, status or valid at cycle %0d", cycle);
        errors++;
      end
      if (rst_n) $fwrite(trace, "C %0d", local_cycle);
      else $fwrite(trace, "R %0d", cycle);
      $fwrite(trace, " %0d %0d %0d %0d %0d %h", tvalid, tready, kind, staged_code, req.code_next,
              value);
      $fwrite(trace, " S %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", stat.pending,
              stat.pending_after, stat.inject_armed, stat.switch_at, stat.code, stat.next_code,
              stat.frames_to_go, stat.frame_count, stat.commit, stat.switched, stat.refused,
              accepted);
      trace_lane(trace, row0, cycle);
      trace_lane(trace, row1, cycle);
      if (tvalid && tready) $fwrite(trace, " D %h", tdata);
      $fwrite(trace, "\n");

      if (tvalid && tready) accepted++;
      holding = tvalid && !tready;
      if (!rst_n) reset_left--;
      else local_cycle++;
      if (cycle % PLM_WORDS == 0)
        $display("tx_framer: cycle %0d of %0d, frame %0d", cycle, cycles, stat.frame_count);
      @(negedge clk);
    end

    $fclose(trace);
    $display("tx_framer: %0d client words accepted, %0d idle lane cycles with unknown fields",
             accepted, idle_unknown);
    if (errors == 0) begin
      $display("TEST PASSED (simulation side, trace.txt is judged by the checker)");
      $finish;
    end
    $fatal(1, "TEST FAILED with %0d errors", errors);
  end

endmodule
