// Register file unit testbench

`timescale 1ns / 1ps

module tb_plm_regfile;
  import plm_pkg::*;

  localparam time ClockPeriod = 10ns;
  localparam time SampleDelay = 4ns;
  localparam logic [31:0] AllOnes = '1;
  localparam logic [31:0] CounterMax = '1;
  localparam int unsigned CounterStepsToMax = 32'hFFFF_FFFF / 255;
  localparam int unsigned RegisterCount = 18;

  // Register table of the specification
  typedef enum int unsigned {
    AccessRo,
    AccessRw,
    AccessW1c,
    AccessWo
  } access_e;

  typedef struct {
    string           name;
    logic [11:0]     address;
    access_e access;
    logic [31:0]     reset_value;
  } register_t;

  register_t registers[RegisterCount];

  initial begin
    registers[0]  = '{"ID", 12'h000, AccessRo, 32'h504C_4D46};
    registers[1]  = '{"CTRL", 12'h004, AccessRw, 32'h0};
    registers[2]  = '{"IRQ_STATUS", 12'h008, AccessW1c, 32'h0};
    registers[3]  = '{"IRQ_ENABLE", 12'h00C, AccessRw, 32'h0};
    registers[4]  = '{"TX_CODE_NEXT", 12'h010, AccessRw, 32'h0};
    registers[5]  = '{"TX_SWITCH_AT", 12'h014, AccessRw, 32'h0};
    registers[6]  = '{"TX_STATUS", 12'h018, AccessRo, 32'h0};
    registers[7]  = '{"TX_INJECT", 12'h01C, AccessRw, 32'h0};
    registers[8]  = '{"RX_PASSES", 12'h020, AccessRw, 32'h5};
    registers[9]  = '{"RX_STATUS", 12'h024, AccessRo, 32'h0};
    registers[10] = '{"CNT_CTRL", 12'h028, AccessWo, 32'h0};
    registers[11] = '{"RX_CNT_CORR_ONES", 12'h030, AccessRo, 32'h0};
    registers[12] = '{"RX_CNT_CORR_ZEROS", 12'h034, AccessRo, 32'h0};
    registers[13] = '{"RX_CNT_FAILED_CW", 12'h038, AccessRo, 32'h0};
    registers[14] = '{"RX_CNT_BAD_BLOCKS", 12'h03C, AccessRo, 32'h0};
    registers[15] = '{"RX_CNT_SLIPS", 12'h040, AccessRo, 32'h0};
    registers[16] = '{"RX_CNT_SKIPPED", 12'h044, AccessRo, 32'h0};
    registers[17] = '{"RX_CNT_LATE_PASSES", 12'h048, AccessRo, 32'h0};
  end

  // Addresses and bits used by the directed checks
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrIrqStatus = 12'h008;
  localparam logic [11:0] AddrIrqEnable = 12'h00C;
  localparam logic [11:0] AddrCodeNext = 12'h010;
  localparam logic [11:0] AddrSwitchAt = 12'h014;
  localparam logic [11:0] AddrTxStatus = 12'h018;
  localparam logic [11:0] AddrInject = 12'h01C;
  localparam logic [11:0] AddrPasses = 12'h020;
  localparam logic [11:0] AddrRxStatus = 12'h024;
  localparam logic [11:0] AddrCntCtrl = 12'h028;
  localparam logic [11:0] AddrCntFirst = 12'h030;

  localparam int unsigned IrqTxRefused = 0;
  localparam int unsigned IrqTxSwitched = 1;
  localparam int unsigned IrqRxLockChange = 2;
  localparam int unsigned IrqRxSlip = 3;
  localparam int unsigned IrqRxSwitchSeen = 4;
  localparam int unsigned IrqRxCodeDisagree = 5;
  localparam int unsigned IrqRxBadBlock = 6;
  localparam int unsigned IrqCntSaturated = 7;

  localparam logic [31:0] CntSnapshot = 32'h1;
  localparam logic [31:0] CntClear = 32'h2;

  // Design under test
  logic                                                clk;
  logic                                                rst_n;
  logic                                                psel;
  logic                                                penable;
  logic                                                pwrite;
  logic         [   PLM_APB_AW-1:0]                    paddr;
  logic         [             31:0]                    pwdata;
  logic         [              3:0]                    pstrb;
  logic         [              2:0]                    pprot;
  logic                                                pready;
  logic         [             31:0]                    prdata;
  logic                                                pslverr;
  logic                                                irq;
  logic                                                tx_reset;
  logic                                                rx_reset;
  plm_tx_req_t                                         tx_req;
  plm_code_e                                           tx_code_next;
  plm_tx_stat_t                                        tx_stat;
  plm_rx_stat_t                                        rx_stat;
  logic         [              2:0]                    rx_passes;
  logic         [PLM_CNT_COUNT-1:0][PLM_CNT_INC_W-1:0] cnt_inc;

  plm_regfile dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .apb_psel_i    (psel),
      .apb_penable_i (penable),
      .apb_pwrite_i  (pwrite),
      .apb_paddr_i   (paddr),
      .apb_pwdata_i  (pwdata),
      .apb_pstrb_i   (pstrb),
      .apb_pprot_i   (pprot),
      .apb_pready_o  (pready),
      .apb_prdata_o  (prdata),
      .apb_pslverr_o (pslverr),
      .irq_o         (irq),
      .tx_reset_o    (tx_reset),
      .rx_reset_o    (rx_reset),
      .tx_req_o      (tx_req),
      .tx_code_next_o(tx_code_next),
      .tx_stat_i     (tx_stat),
      .rx_stat_i     (rx_stat),
      .rx_passes_o   (rx_passes),
      .cnt_inc_i     (cnt_inc)
  );

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = !clk;

  // Checking
  int errors = 0;
  int checks = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR at %0t: %s", $time, what);
    end
  endfunction

  function automatic void check_value(logic [31:0] actual, logic [31:0] expected, string what);
    check(actual === expected, $sformatf("%s: got 0x%08x, expected 0x%08x", what, actual, expected
          ));
  endfunction

  // Count transmit requests just before each edge
  int          code_next_pulses = 0;
  int          switch_at_pulses = 0;
  int          inject_pulses = 0;
  plm_tx_req_t last_request;

  initial begin
    forever begin
      @(negedge clk);
      #(SampleDelay);
      if (rst_n) begin
        if (tx_req.code_next_wr) code_next_pulses++;
        if (tx_req.switch_at_wr) switch_at_pulses++;
        if (tx_req.inject_wr) inject_pulses++;
        if (tx_req.code_next_wr || tx_req.switch_at_wr || tx_req.inject_wr) begin
          last_request = tx_req;
        end
      end
    end
  end

  // Stimulus of the status inputs
  plm_tx_stat_t tx_base;
  plm_rx_stat_t rx_base;

  task automatic set_tx_base(plm_tx_stat_t value);
    @(negedge clk);
    tx_base = value;
    tx_stat = value;
  endtask

  task automatic set_rx_base(plm_rx_stat_t value);
    @(negedge clk);
    rx_base = value;
    rx_stat = value;
  endtask

  // Drive events and increments for exactly one cycle
  task automatic pulse(plm_tx_stat_t tx_events, plm_rx_stat_t rx_events,
                       logic [PLM_CNT_COUNT-1:0][PLM_CNT_INC_W-1:0] increments);
    @(negedge clk);
    tx_stat = tx_base | tx_events;
    rx_stat = rx_base | rx_events;
    cnt_inc = increments;
    @(negedge clk);
    tx_stat = tx_base;
    rx_stat = rx_base;
    cnt_inc = '0;
  endtask

  // Run one APB transfer, with optional events in its access cycle
  task automatic apb_access(bit write, logic [11:0] address, logic [31:0] data, logic [3:0] strobe,
                            output logic [31:0] read_data, output bit error,
                            input plm_tx_stat_t tx_events = '0, input plm_rx_stat_t rx_events = '0,
                            input logic [PLM_CNT_COUNT-1:0][PLM_CNT_INC_W-1:0] increments = '0);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = write ? strobe : 4'h0;
    pprot = 3'($urandom);

    @(negedge clk);
    penable = 1'b1;
    tx_stat = tx_base | tx_events;
    rx_stat = rx_base | rx_events;
    cnt_inc = increments;
    #(SampleDelay);
    check(pready === 1'b1, $sformatf("pready high in access to 0x%03x", address));
    read_data = prdata;
    error = pslverr;

    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 12'($urandom);
    pwdata = $urandom;
    tx_stat = tx_base;
    rx_stat = rx_base;
    cnt_inc = '0;
  endtask

  task automatic write_ok(logic [11:0] address, logic [31:0] data,
                          input plm_tx_stat_t tx_events = '0, input plm_rx_stat_t rx_events = '0,
                          input logic [PLM_CNT_COUNT-1:0][PLM_CNT_INC_W-1:0] increments = '0);
    logic [31:0] unused_data;
    bit          error;
    apb_access(1'b1, address, data, 4'hF, unused_data, error, tx_events, rx_events, increments);
    check(!error, $sformatf("no PSLVERR on write of 0x%08x to 0x%03x", data, address));
  endtask

  task automatic write_error(logic [11:0] address, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] unused_data;
    bit          error;
    apb_access(1'b1, address, data, strobe, unused_data, error);
    check(error, $sformatf("PSLVERR on write of 0x%08x strobe 0x%x to 0x%03x", data, strobe, address
          ));
  endtask

  task automatic read_expect(logic [11:0] address, logic [31:0] expected, string what);
    logic [31:0] data;
    bit          error;
    apb_access(1'b0, address, '0, '0, data, error);
    check(!error, $sformatf("no PSLVERR on read of %s", what));
    check_value(data, expected, what);
  endtask

  task automatic read_error(logic [11:0] address);
    logic [31:0] unused_data;
    bit          error;
    apb_access(1'b0, address, '0, '0, unused_data, error);
    check(error, $sformatf("PSLVERR on read of undefined 0x%03x", address));
  endtask

  function automatic plm_tx_stat_t tx_event(int unsigned source);
    plm_tx_stat_t value;
    value = '0;
    if (source == IrqTxRefused) value.refused = 1'b1;
    if (source == IrqTxSwitched) value.switched = 1'b1;
    return value;
  endfunction

  function automatic plm_rx_stat_t rx_event(int unsigned source);
    plm_rx_stat_t value;
    value = '0;
    if (source == IrqRxLockChange) value.lock_change = 1'b1;
    if (source == IrqRxSlip) value.slip = 1'b1;
    if (source == IrqRxSwitchSeen) value.switch_event = 1'b1;
    if (source == IrqRxCodeDisagree) value.disagree_event = 1'b1;
    if (source == IrqRxBadBlock) value.bad_block = 1'b1;
    return value;
  endfunction

  // Expected TX_STATUS and RX_STATUS from the bit positions of the table
  function automatic logic [31:0] tx_status_word(plm_tx_stat_t stat, logic refused);
    return {
      stat.frame_count,
      1'b0,
      stat.frames_to_go,
      1'(stat.next_code),
      1'(stat.code),
      refused,
      stat.pending
    };
  endfunction

  function automatic logic [31:0] rx_status_word(plm_rx_stat_t stat, logic disagree,
                                                 logic [2:0] passes);
    return {stat.frame_count, 9'b0, passes, disagree, stat.switch_seen, 1'(stat.code), stat.locked};
  endfunction

  // Live counter model
  logic [PLM_CNT_COUNT-1:0][31:0] model_live;

  function automatic logic [31:0] saturating_add(logic [31:0] value,
                                                 logic [PLM_CNT_INC_W-1:0] step);
    logic [32:0] sum;
    sum = {1'b0, value} + 33'(step);
    return sum[32] ? CounterMax : sum[31:0];
  endfunction

  task automatic read_snapshots(string what);
    for (int cnt = 0; cnt < PLM_CNT_COUNT; cnt++) begin
      read_expect(AddrCntFirst + 12'(4 * cnt), model_live[cnt], $sformatf(
                  "%s counter %0d", what, cnt));
    end
  endtask

  // Tests
  task automatic test_reset();
    $display("regfile: reset and pready");
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check(pready === 1'b0, "pready low in reset");
    check(irq === 1'b0, "irq low in reset");
    check(tx_reset === 1'b0 && rx_reset === 1'b0, "soft resets clear in reset");
    check(rx_passes === 3'd0, "no passes in effect in reset");

    // Release so that edge e follows within half a cycle
    rst_n = 1'b1;
    #1ns;
    check(pready === 1'b0, "pready low before edge e");
    @(posedge clk);
    #1ns;
    check(pready === 1'b1, "pready high after edge e");
  endtask

  task automatic test_reset_values();
    $display("regfile: reset value of every register");
    foreach (registers[index]) begin
      read_expect(registers[index].address, registers[index].reset_value, registers[index].name);
    end
  endtask

  task automatic test_access_types();
    int requests_before;
    logic [11:0] undefined[7] = '{12'h02C, 12'h04C, 12'h050, 12'h080, 12'h100, 12'h800, 12'hFFC};

    $display("regfile: read-only registers refuse writes");
    foreach (registers[index]) begin
      if (registers[index].access == AccessRo) begin
        write_error(registers[index].address, AllOnes, 4'hF);
        read_expect(registers[index].address, registers[index].reset_value, {
                    registers[index].name, " after refused write"});
      end
    end

    $display("regfile: read-write registers");
    write_ok(AddrCtrl, AllOnes);
    check(tx_reset === 1'b1 && rx_reset === 1'b1, "CTRL drives both soft resets");
    read_expect(AddrCtrl, 32'h3, "CTRL all ones");
    write_ok(AddrCtrl, 32'h2);
    check(tx_reset === 1'b0 && rx_reset === 1'b1, "CTRL rx_reset alone");
    write_ok(AddrCtrl, 32'h0);
    check(tx_reset === 1'b0 && rx_reset === 1'b0, "CTRL cleared");
    read_expect(AddrCtrl, 32'h0, "CTRL cleared");

    write_ok(AddrIrqEnable, AllOnes);
    read_expect(AddrIrqEnable, 32'hFF, "IRQ_ENABLE all ones");
    write_ok(AddrIrqEnable, 32'h0);
    read_expect(AddrIrqEnable, 32'h0, "IRQ_ENABLE cleared");

    write_ok(AddrCodeNext, AllOnes);
    read_expect(AddrCodeNext, 32'h1, "TX_CODE_NEXT all ones");
    check(tx_code_next === PLM_CODE_T4, "staged code output T4");
    write_ok(AddrCodeNext, 32'h0);
    read_expect(AddrCodeNext, 32'h0, "TX_CODE_NEXT cleared");
    check(tx_code_next === PLM_CODE_T3, "staged code output T3");

    for (int passes = 0; passes <= 5; passes++) begin
      write_ok(AddrPasses, 32'hFFFF_FFF8 | 32'(passes));
      read_expect(AddrPasses, 32'(passes), $sformatf("RX_PASSES %0d", passes));
    end

    $display("regfile: write-only CNT_CTRL reads zero");
    write_ok(AddrCntCtrl, 32'h0);
    read_expect(AddrCntCtrl, 32'h0, "CNT_CTRL");

    $display("regfile: PSLVERR on undefined addresses");
    foreach (undefined[index]) begin
      read_error(undefined[index]);
      write_error(undefined[index], AllOnes, 4'hF);
    end

    $display("regfile: address bits 1:0 ignored");
    read_expect(AddrId | 12'h3, 32'h504C_4D46, "ID at byte offset 3");
    write_ok(AddrIrqEnable | 12'h1, 32'h5A);
    read_expect(AddrIrqEnable | 12'h2, 32'h5A, "IRQ_ENABLE at byte offset");
    write_ok(AddrIrqEnable, 32'h0);

    $display("regfile: PSLVERR on RX_PASSES 6 and 7");
    write_ok(AddrPasses, 32'h4);
    write_error(AddrPasses, 32'h6, 4'hF);
    write_error(AddrPasses, 32'h7, 4'hF);
    write_error(AddrPasses, 32'hFFFF_FFFF, 4'hF);
    read_expect(AddrPasses, 32'h4, "RX_PASSES after refused values");
    write_ok(AddrPasses, 32'h5);

    $display("regfile: PSLVERR on partial strobes");
    requests_before = code_next_pulses + switch_at_pulses + inject_pulses;
    foreach (registers[index]) begin
      if (registers[index].access != AccessRo) begin
        for (int strobe = 0; strobe < 15; strobe++) begin
          write_error(registers[index].address, AllOnes, 4'(strobe));
        end
      end
    end
    check(tx_reset === 1'b0 && rx_reset === 1'b0, "CTRL unchanged after partial writes");
    check(code_next_pulses + switch_at_pulses + inject_pulses == requests_before,
          "no transmit request from partial writes");
    foreach (registers[index]) begin
      read_expect(registers[index].address, registers[index].reset_value, {
                  registers[index].name, " after partial writes"});
    end
  endtask

  task automatic test_transmit_requests();
    plm_tx_stat_t stat;
    int           pulses_before;
    int           switch_before;
    int           inject_before;

    $display("regfile: TX_SWITCH_AT and TX_INJECT forwarded as pulses");
    pulses_before = code_next_pulses;
    switch_before = switch_at_pulses;
    inject_before = inject_pulses;
    write_ok(AddrCodeNext, 32'h1);
    check(code_next_pulses == pulses_before + 1 && last_request.code_next_wr, "TX_CODE_NEXT pulse");
    write_ok(AddrSwitchAt, 32'h0000_1234);
    check(switch_at_pulses == switch_before + 1, "one TX_SWITCH_AT pulse");
    check(
        last_request.switch_at_wr && last_request.wdata == 32'h0000_1234
          && last_request.code_next == PLM_CODE_T4,
        "TX_SWITCH_AT request content");
    write_ok(AddrInject, 32'h8000_0000 | (32'd17 << 9) | 32'd300);
    check(inject_pulses == inject_before + 1, "one TX_INJECT pulse");
    check(last_request.inject_wr && last_request.wdata == (32'h8000_0000 | (32'd17 << 9) | 32'd300),
          "TX_INJECT request content");
    read_expect(AddrInject, (32'd17 << 9) | 32'd300, "TX_INJECT row and col, not armed");

    $display("regfile: TX_SWITCH_AT reads the accepted target, TX_INJECT arm the framer");
    stat = '0;
    stat.switch_at = 16'hBEEF;
    stat.inject_armed = 1'b1;
    set_tx_base(stat);
    read_expect(AddrSwitchAt, 32'h0000_1234, "TX_SWITCH_AT keeps the accepted target");
    read_expect(AddrInject, 32'h8000_0000 | (32'd17 << 9) | 32'd300, "TX_INJECT armed");

    $display("regfile: out-of-range injection keeps row and col");
    write_ok(AddrInject, 32'h8000_0000 | (32'd480 << 9) | 32'd2);
    check(inject_pulses == inject_before + 2, "out-of-range TX_INJECT still forwarded");
    read_expect(AddrInject, 32'h8000_0000 | (32'd17 << 9) | 32'd300, "TX_INJECT after col 480");
    write_ok(AddrInject, 32'h8000_0000 | (32'd5 << 9) | 32'd511);
    read_expect(AddrInject, 32'h8000_0000 | (32'd17 << 9) | 32'd300, "TX_INJECT after row 511");
    write_ok(AddrInject, (32'd479 << 9) | 32'd479);
    read_expect(AddrInject, 32'h8000_0000 | (32'd479 << 9) | 32'd479, "TX_INJECT row 479 col 479");
    set_tx_base('0);

    $display("regfile: framer refusal sets the sticky bit");
    read_expect(AddrTxStatus, 32'h0, "TX_STATUS before refusal");
    pulse(tx_event(IrqTxRefused), '0, '0);
    read_expect(AddrTxStatus, 32'h2, "TX_STATUS.refused after framer refusal");
    read_expect(AddrIrqStatus, 32'h1, "IRQ_STATUS.TX_REFUSED after framer refusal");
    write_ok(AddrIrqStatus, 32'h1);
    read_expect(AddrTxStatus, 32'h0, "TX_STATUS.refused cleared");

    $display("regfile: TX_CODE_NEXT refused while a switch is pending");
    stat = '0;
    stat.pending = 1'b1;
    stat.pending_after = 1'b1;
    set_tx_base(stat);
    pulses_before = code_next_pulses;
    write_ok(AddrCodeNext, 32'h0);
    check(code_next_pulses == pulses_before, "refused TX_CODE_NEXT not forwarded");
    read_expect(AddrCodeNext, 32'h1, "TX_CODE_NEXT unchanged");
    check(tx_code_next === PLM_CODE_T4, "staged code output unchanged");
    read_expect(AddrIrqStatus, 32'h1, "TX_REFUSED after TX_CODE_NEXT refusal");
    write_ok(AddrIrqStatus, 32'h1);

    $display("regfile: TX_CODE_NEXT accepted in the commit cycle of the switch frame");
    stat.pending_after = 1'b0;
    set_tx_base(stat);
    write_ok(AddrCodeNext, 32'h0);
    check(code_next_pulses == pulses_before + 1, "TX_CODE_NEXT forwarded");
    read_expect(AddrCodeNext, 32'h0, "TX_CODE_NEXT written");
    read_expect(AddrIrqStatus, 32'h0, "no refusal");

    $display("regfile: TX_CODE_NEXT refused when the write arms the pending flag");
    stat.pending = 1'b0;
    stat.pending_after = 1'b1;
    set_tx_base(stat);
    write_ok(AddrCodeNext, 32'h1);
    read_expect(AddrCodeNext, 32'h0, "TX_CODE_NEXT unchanged");
    read_expect(AddrIrqStatus, 32'h1, "TX_REFUSED set");
    write_ok(AddrIrqStatus, 32'h1);
    set_tx_base('0);

    $display("regfile: transmit soft reset refuses TX_SWITCH_AT and TX_INJECT");
    switch_before = switch_at_pulses;
    inject_before = inject_pulses;
    write_ok(AddrCtrl, 32'h1);
    write_ok(AddrSwitchAt, 32'h0000_0040);
    write_ok(AddrInject, 32'h8000_0000 | (32'd1 << 9) | 32'd2);
    check(switch_at_pulses == switch_before && inject_pulses == inject_before,
          "no requests forwarded in soft reset");
    read_expect(AddrInject, (32'd479 << 9) | 32'd479, "TX_INJECT unchanged in soft reset");
    read_expect(AddrSwitchAt, 32'h0000_1234, "TX_SWITCH_AT unchanged in soft reset");
    read_expect(AddrIrqStatus, 32'h1, "TX_REFUSED set in soft reset");
    read_expect(AddrTxStatus, 32'h2, "TX_STATUS shows only refused in soft reset");
    write_ok(AddrIrqStatus, 32'h1);
    pulses_before = code_next_pulses;
    write_ok(AddrCodeNext, 32'h1);
    check(code_next_pulses == pulses_before + 1, "TX_CODE_NEXT accepted in soft reset");
    check(tx_code_next === PLM_CODE_T4, "staged code for frame 0");
    read_expect(AddrIrqStatus, 32'h0, "no refusal of TX_CODE_NEXT in soft reset");
    write_ok(AddrCtrl, 32'h0);
    write_ok(AddrSwitchAt, 32'h0000_0040);
    check(switch_at_pulses == switch_before + 1, "TX_SWITCH_AT forwarded after soft reset");
    read_expect(AddrSwitchAt, 32'h0000_0040, "TX_SWITCH_AT accepted after soft reset");

    $display("regfile: TX_STATUS fields");
    for (int trial = 0; trial < 20; trial++) begin
      stat = plm_tx_stat_t'($bits(plm_tx_stat_t)'({$urandom, $urandom}));
      stat.refused = 1'b0;
      stat.switched = 1'b0;
      set_tx_base(stat);
      read_expect(AddrTxStatus, tx_status_word(stat, 1'b0), $sformatf("TX_STATUS trial %0d", trial
                  ));
      read_expect(AddrSwitchAt, 32'h0000_0040, $sformatf("TX_SWITCH_AT trial %0d", trial));
    end
    set_tx_base('0);
  endtask

  task automatic test_interrupts();
    plm_tx_stat_t tx_events;
    plm_rx_stat_t rx_events;

    $display("regfile: every source sets its bit and drives irq one edge later");
    write_ok(AddrIrqEnable, 32'hFF);
    for (int source = 0; source < PLM_IRQ_COUNT - 1; source++) begin
      pulse(tx_event(source), rx_event(source), '0);
      check(irq === 1'b0, $sformatf("irq still low one edge after source %0d", source));
      @(negedge clk);
      check(irq === 1'b1, $sformatf("irq high two edges after source %0d", source));
      read_expect(AddrIrqStatus, 32'(1) << source, $sformatf("IRQ_STATUS source %0d", source));
      write_ok(AddrIrqStatus, 32'(1) << source);
      check(irq === 1'b1, "irq still high at the clearing edge");
      @(negedge clk);
      check(irq === 1'b0, $sformatf("irq low after clearing source %0d", source));
      read_expect(AddrIrqStatus, 32'h0, $sformatf("IRQ_STATUS cleared source %0d", source));
    end

    $display("regfile: enable gates irq");
    write_ok(AddrIrqEnable, 32'h0);
    pulse(tx_event(IrqTxSwitched), '0, '0);
    repeat (3) @(negedge clk);
    check(irq === 1'b0, "irq low with enable clear");
    write_ok(AddrIrqEnable, 32'(1) << IrqTxSwitched);
    check(irq === 1'b0, "irq low at the enabling edge");
    @(negedge clk);
    check(irq === 1'b1, "irq high one edge after enable");
    write_ok(AddrIrqEnable, ~(32'(1) << IrqTxSwitched));
    @(negedge clk);
    check(irq === 1'b0, "irq low after other enables only");
    write_ok(AddrIrqStatus, AllOnes);
    write_ok(AddrIrqEnable, 32'hFF);

    $display("regfile: set wins over W1C in the same cycle");
    pulse(tx_event(IrqTxSwitched), rx_event(IrqRxSlip), '0);
    read_expect(AddrIrqStatus, 32'h0A, "two bits set");
    tx_events = tx_event(IrqTxSwitched);
    rx_events = '0;
    write_ok(AddrIrqStatus, 32'hFF, tx_events, rx_events);
    read_expect(AddrIrqStatus, 32'h02, "set bit survives its clear, the other clears");
    tx_events = '0;
    rx_events = rx_event(IrqRxBadBlock);
    write_ok(AddrIrqStatus, 32'h02, tx_events, rx_events);
    read_expect(AddrIrqStatus, 32'h40, "clear of one bit while another sets");
    write_ok(AddrIrqStatus, 32'h40);
    read_expect(AddrIrqStatus, 32'h0, "all clear");

    $display("regfile: W1C with zeros and reserved bits changes nothing");
    pulse(tx_event(IrqTxRefused), rx_event(IrqRxLockChange), '0);
    write_ok(AddrIrqStatus, 32'hFFFF_FF00);
    read_expect(AddrIrqStatus, 32'h05, "reserved W1C bits ignored");
    write_ok(AddrIrqStatus, 32'h05);
    write_ok(AddrIrqEnable, 32'h0);
  endtask

  task automatic test_counters();
    logic         [PLM_CNT_COUNT-1:0][PLM_CNT_INC_W-1:0] increments;
    logic         [PLM_CNT_COUNT-1:0][             31:0] expected_live;
    plm_tx_stat_t                                        no_tx;
    plm_rx_stat_t                                        no_rx;

    no_tx = '0;
    no_rx = '0;
    model_live = '0;

    $display("regfile: counters count and snapshot");
    for (int cycle = 0; cycle < 50; cycle++) begin
      for (int cnt = 0; cnt < PLM_CNT_COUNT; cnt++) begin
        increments[cnt] = PLM_CNT_INC_W'($urandom);
        model_live[cnt] = saturating_add(model_live[cnt], increments[cnt]);
      end
      pulse(no_tx, no_rx, increments);
    end
    expected_live = model_live;
    model_live = '0;
    read_snapshots("snapshot registers before any snapshot");
    write_ok(AddrCntCtrl, CntSnapshot);
    model_live = expected_live;
    read_snapshots("first snapshot");

    $display("regfile: snapshot holds the value at the snapshot");
    for (int cycle = 0; cycle < 50; cycle++) begin
      for (int cnt = 0; cnt < PLM_CNT_COUNT; cnt++) begin
        increments[cnt] = PLM_CNT_INC_W'($urandom);
      end
      pulse(no_tx, no_rx, increments);
    end
    read_snapshots("snapshot unchanged by later increments");
    write_ok(AddrCntCtrl, CntClear);
    write_ok(AddrCntCtrl, CntSnapshot);
    model_live = '0;
    read_snapshots("after clear");

    $display("regfile: snapshot and increment in one cycle");
    for (int cnt = 0; cnt < PLM_CNT_COUNT; cnt++) begin
      increments[cnt] = PLM_CNT_INC_W'(cnt + 3);
    end
    pulse(no_tx, no_rx, increments);
    for (int cnt = 0; cnt < PLM_CNT_COUNT; cnt++) begin
      model_live[cnt] = 32'(cnt + 3);
    end
    write_ok(AddrCntCtrl, CntSnapshot, no_tx, no_rx, increments);
    read_snapshots("snapshot before the same-cycle increment");
    write_ok(AddrCntCtrl, CntSnapshot);
    for (int cnt = 0; cnt < PLM_CNT_COUNT; cnt++) begin
      model_live[cnt] = 32'(2 * (cnt + 3));
    end
    read_snapshots("live counter kept the same-cycle increment");

    $display("regfile: clear and increment in one cycle");
    for (int cnt = 0; cnt < PLM_CNT_COUNT; cnt++) begin
      increments[cnt] = PLM_CNT_INC_W'(10 * cnt + 1);
    end
    write_ok(AddrCntCtrl, CntClear, no_tx, no_rx, increments);
    write_ok(AddrCntCtrl, CntSnapshot);
    for (int cnt = 0; cnt < PLM_CNT_COUNT; cnt++) begin
      model_live[cnt] = 32'(10 * cnt + 1);
    end
    read_snapshots("clear keeps the same-cycle increment");

    $display("regfile: snapshot and clear in one write");
    for (int cnt = 0; cnt < PLM_CNT_COUNT; cnt++) begin
      increments[cnt] = PLM_CNT_INC_W'(cnt + 100);
    end
    write_ok(AddrCntCtrl, CntSnapshot | CntClear, no_tx, no_rx, increments);
    read_snapshots("snapshot taken before the clear");
    write_ok(AddrCntCtrl, CntSnapshot);
    for (int cnt = 0; cnt < PLM_CNT_COUNT; cnt++) begin
      model_live[cnt] = 32'(cnt + 100);
    end
    read_snapshots("live counters restart from the increment");
    write_ok(AddrCntCtrl, CntClear);
    read_expect(AddrIrqStatus, 32'h0, "no saturation so far");
  endtask

  task automatic test_saturation();
    $display("regfile: counters saturate at 0xFFFFFFFF (%0d cycles)", CounterStepsToMax + 1);
    write_ok(AddrIrqStatus, AllOnes);
    write_ok(AddrIrqEnable, 32'(1) << IrqCntSaturated);

    // Put counters 1 to 5 one ahead so that they overflow past the maximum
    @(negedge clk);
    for (int cnt = 1; cnt < PLM_CNT_COUNT; cnt++) cnt_inc[cnt] = 8'd1;
    @(negedge clk);
    cnt_inc = {PLM_CNT_COUNT{8'd255}};
    repeat (CounterStepsToMax - 1) @(negedge clk);
    @(negedge clk);
    check(irq === 1'b0, "irq low at the edge that reaches the maximum");
    @(negedge clk);
    check(irq === 1'b1, "irq high one edge after the maximum");
    repeat (20) @(negedge clk);
    cnt_inc = '0;
    write_ok(AddrCntCtrl, CntSnapshot);
    for (int cnt = 0; cnt < PLM_CNT_COUNT; cnt++) model_live[cnt] = CounterMax;
    read_snapshots("saturated");
    read_expect(AddrIrqStatus, 32'h80, "CNT_SATURATED");

    $display("regfile: a saturated counter does not set CNT_SATURATED again");
    write_ok(AddrIrqStatus, 32'h80);
    pulse('0, '0, {PLM_CNT_COUNT{8'd7}});
    read_expect(AddrIrqStatus, 32'h0, "no new saturation event");
    write_ok(AddrCntCtrl, CntClear);
    write_ok(AddrCntCtrl, CntSnapshot);
    model_live = '0;
    read_snapshots("cleared after saturation");
    write_ok(AddrIrqEnable, 32'h0);
  endtask

  task automatic test_receive();
    plm_rx_stat_t stat;
    plm_rx_stat_t boundary;

    boundary = '0;
    boundary.block_start = 1'b1;

    $display("regfile: RX_PASSES commits at the block boundary");
    check(rx_passes === 3'd0, "no passes in effect before the first boundary");
    pulse('0, boundary, '0);
    check(rx_passes === 3'd5, "reset value in effect after the first boundary");
    read_expect(AddrRxStatus, 32'h50, "RX_STATUS passes 5");
    write_ok(AddrPasses, 32'h3);
    read_expect(AddrPasses, 32'h3, "RX_PASSES stored at once");
    check(rx_passes === 3'd5, "old value in effect until the boundary");
    read_expect(AddrRxStatus, 32'h50, "RX_STATUS still shows 5");
    pulse('0, boundary, '0);
    check(rx_passes === 3'd3, "new value in effect after the boundary");
    read_expect(AddrRxStatus, 32'h30, "RX_STATUS shows 3");

    $display("regfile: RX_PASSES write in a boundary cycle waits for the next boundary");
    write_ok(AddrPasses, 32'h1, '0, boundary);
    check(rx_passes === 3'd3, "boundary cycle commits the old value");
    read_expect(AddrRxStatus, 32'h30, "RX_STATUS still 3");
    read_expect(AddrPasses, 32'h1, "RX_PASSES reads the new value");
    pulse('0, boundary, '0);
    check(rx_passes === 3'd1, "following boundary commits the write");
    read_expect(AddrRxStatus, 32'h10, "RX_STATUS shows 1");

    $display("regfile: RX_STATUS fields");
    for (int trial = 0; trial < 20; trial++) begin
      stat = plm_rx_stat_t'($bits(plm_rx_stat_t)'($urandom));
      stat.block_start = 1'b0;
      stat.lock_change = 1'b0;
      stat.slip = 1'b0;
      stat.switch_event = 1'b0;
      stat.disagree_event = 1'b0;
      stat.bad_block = 1'b0;
      set_rx_base(stat);
      read_expect(AddrRxStatus, rx_status_word(stat, 1'b0, 3'd1), $sformatf(
                  "RX_STATUS trial %0d", trial));
    end

    $display("regfile: RX_STATUS.code_disagree mirrors the interrupt bit");
    pulse('0, rx_event(IrqRxCodeDisagree), '0);
    read_expect(AddrRxStatus, rx_status_word(stat, 1'b1, 3'd1), "RX_STATUS with disagree");
    write_ok(AddrIrqStatus, 32'(1) << IrqRxCodeDisagree);
    read_expect(AddrRxStatus, rx_status_word(stat, 1'b0, 3'd1),
                "RX_STATUS after clearing disagree");

    $display("regfile: receive soft reset");
    pulse('0, rx_event(IrqRxCodeDisagree), {PLM_CNT_COUNT{8'd9}});
    write_ok(AddrCtrl, 32'h2);
    check(rx_reset === 1'b1, "rx_reset driven");
    read_expect(AddrRxStatus, 32'h0, "RX_STATUS reset value in soft reset");
    check(rx_passes === 3'd0, "no passes in effect in soft reset");
    pulse('0, boundary, '0);
    check(rx_passes === 3'd0, "boundary ignored in soft reset");
    read_expect(AddrPasses, 32'h1, "RX_PASSES kept in soft reset");
    write_ok(AddrCntCtrl, CntSnapshot);
    model_live = {PLM_CNT_COUNT{32'd9}};
    read_snapshots("counters kept in soft reset");
    read_expect(AddrIrqStatus, 32'(1) << IrqRxCodeDisagree, "IRQ_STATUS kept in soft reset");
    write_ok(AddrCtrl, 32'h0);
    pulse('0, boundary, '0);
    check(rx_passes === 3'd1, "RX_PASSES in effect again after soft reset");
    write_ok(AddrIrqStatus, AllOnes);
    write_ok(AddrCntCtrl, CntClear);
    set_rx_base('0);
  endtask

  task automatic test_short_reset();
    $display("regfile: reset pulse between two edges in a receive soft reset");
    model_live = '0;
    pulse('0, '0, {PLM_CNT_COUNT{8'd5}});
    write_ok(AddrCtrl, 32'h2);
    check(rx_reset === 1'b1, "rx_reset driven before the pulse");

    // Pulse rst_ni low for 2 ns between a falling and the next rising edge
    @(negedge clk);
    #1ns;
    rst_n = 1'b0;
    #2ns;
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    check(rx_reset === 1'b0 && tx_reset === 1'b0, "soft resets cleared by the pulse");
    read_expect(AddrCtrl, 32'h0, "CTRL after the pulse");
    write_ok(AddrCntCtrl, CntSnapshot);
    read_snapshots("counters after the pulse");

    $display("regfile: reset of one edge in a receive soft reset");
    pulse('0, '0, {PLM_CNT_COUNT{8'd7}});
    write_ok(AddrCtrl, 32'h2);
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    read_expect(AddrCtrl, 32'h0, "CTRL after the one-edge reset");
    write_ok(AddrCntCtrl, CntSnapshot);
    read_snapshots("counters after the one-edge reset");
  endtask

  // Drive the setup phase of a CTRL write of zero and enter its access phase
  task automatic start_ctrl_write();
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = AddrCtrl;
    pwdata = '0;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
  endtask

  // Finish an access phase that a reset stretched into a wait state
  task automatic finish_stretched_access(string what);
    int edges = 0;
    do begin
      @(posedge clk);
      edges++;
    end while (pready !== 1'b1 && edges < 4);
    check(pready === 1'b1, $sformatf("pready high within %0d edges %s", edges, what));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic test_reset_in_access();
    $display("regfile: reset pulse in the access phase of a write");
    start_ctrl_write();

    // Pulse rst_ni low between a falling and the access edge
    #1ns;
    rst_n = 1'b0;
    #2ns;
    rst_n = 1'b1;
    finish_stretched_access("after the pulse");
    read_expect(AddrCtrl, 32'h0, "CTRL after the pulse in an access");

    $display("regfile: reset of one edge in the access phase of a write");
    start_ctrl_write();
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    finish_stretched_access("after the one-edge reset");
    read_expect(AddrCtrl, 32'h0, "CTRL after the one-edge reset in an access");
  endtask

  // Main sequence
  initial begin
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    tx_base = '0;
    rx_base = '0;
    tx_stat = '0;
    rx_stat = '0;
    cnt_inc = '0;
    last_request = '0;
    void'($urandom(32'd7));

    test_reset();
    test_reset_values();
    test_access_types();
    test_transmit_requests();
    test_interrupts();
    test_counters();
    test_receive();
    test_saturation();
    test_short_reset();
    test_reset_in_access();

    repeat (5) @(negedge clk);
    $display("regfile: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  // Stop a hung run
  initial begin
    #(ClockPeriod * 64'd40_000_000);
    $display("regfile: watchdog expired");
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

endmodule
