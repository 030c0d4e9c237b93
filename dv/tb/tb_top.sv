// Palmira-FEC top-level testbench

`include "plm_assert.svh"

module tb_top;

  import plm_pkg::*;
  import plm_tb_pkg::*;

  localparam longint FRAME_EDGES = longint'(PLM_WORDS);
  localparam longint COMMIT_LEAD = longint'(PLM_TX_COMMIT_LEAD);
  localparam longint NEVER = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam int unsigned RESET_EDGES = 4;
  localparam longint FRAME_COUNT_WRAP = 64'd1 << 16;
  localparam longint SWITCH_MIN = longint'(PLM_SWITCH_MIN);
  localparam longint SWITCH_MAX = longint'(PLM_SWITCH_MAX);

  // TX_STATUS fields
  localparam int unsigned STATUS_PENDING = 0;
  localparam int unsigned STATUS_REFUSED = 1;

  // TX_INJECT fields
  localparam int unsigned INJECT_COL_LSB = 9;
  localparam int unsigned INJECT_ARM = 31;

  // CTRL fields
  localparam logic [31:0] CTRL_TX_RESET = 32'h1;
  localparam logic [31:0] CTRL_RX_RESET = 32'h2;

  // Clock and reset
  logic                  clk;
  logic                  rst_n;
  logic [          63:0] edge_count;

  // APB
  logic                  apb_psel;
  logic                  apb_penable;
  logic                  apb_pwrite;
  logic [PLM_APB_AW-1:0] apb_paddr;
  logic [          31:0] apb_pwdata;
  logic [           3:0] apb_pstrb;
  logic [           2:0] apb_pprot;
  logic                  apb_pready;
  logic [          31:0] apb_prdata;
  logic                  apb_pslverr;
  logic                  irq;

  // Transmit
  logic                  tx_client_tvalid;
  logic [     PLM_W-1:0] tx_client_tdata;
  logic                  tx_client_tready;
  logic                  tx_line_valid;
  logic [     PLM_W-1:0] tx_line_data;

  // Receive
  logic                  rx_line_valid;
  logic [     PLM_W-1:0] rx_line_data;
  logic                  rx_client_tvalid;
  logic [     PLM_W-1:0] rx_client_tdata;
  logic                  rx_client_tuser;
  logic                  rx_client_tlast;
  logic                  driver_valid;
  logic [     PLM_W-1:0] driver_data;
  logic                  channel_valid;
  logic [     PLM_W-1:0] channel_data;

  plm_tb_clock_reset u_clock (
      .clk_o (clk),
      .rst_no(rst_n),
      .edge_o(edge_count)
  );

  plm_tb_trace_writer u_trace (
      .clk_i (clk),
      .edge_i(edge_count)
  );

  plm_tb_apb_master u_apb (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .edge_i       (edge_count),
      .apb_psel_o   (apb_psel),
      .apb_penable_o(apb_penable),
      .apb_pwrite_o (apb_pwrite),
      .apb_paddr_o  (apb_paddr),
      .apb_pwdata_o (apb_pwdata),
      .apb_pstrb_o  (apb_pstrb),
      .apb_pprot_o  (apb_pprot),
      .apb_pready_i (apb_pready),
      .apb_prdata_i (apb_prdata),
      .apb_pslverr_i(apb_pslverr),
      .irq_i        (irq)
  );

  plm_tb_tx_source u_source (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .edge_i  (edge_count),
      .tvalid_o(tx_client_tvalid),
      .tdata_o (tx_client_tdata),
      .tready_i(tx_client_tready)
  );

  plm_tb_line_monitor u_line_monitor (
      .clk_i       (clk),
      .edge_i      (edge_count),
      .line_valid_i(tx_line_valid),
      .line_data_i (tx_line_data)
  );

  plm_tb_rx_driver u_rx_driver (
      .clk_i       (clk),
      .edge_i      (edge_count),
      .line_valid_o(driver_valid),
      .line_data_o (driver_data)
  );

  plm_tb_line_channel u_channel (
      .clk_i      (clk),
      .edge_i     (edge_count),
      .in_valid_i (tx_line_valid),
      .in_data_i  (tx_line_data),
      .out_valid_o(channel_valid),
      .out_data_o (channel_data)
  );

  // Merge the loopback channel and the word driver
  assign rx_line_valid = channel_valid || driver_valid;
  assign rx_line_data  = channel_valid ? channel_data : driver_data;

  plm_tb_rx_monitor u_rx_monitor (
      .clk_i   (clk),
      .edge_i  (edge_count),
      .tvalid_i(rx_client_tvalid),
      .tdata_i (rx_client_tdata),
      .tuser_i (rx_client_tuser),
      .tlast_i (rx_client_tlast)
  );

  plm_fec_top u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .apb_psel_i        (apb_psel),
      .apb_penable_i     (apb_penable),
      .apb_pwrite_i      (apb_pwrite),
      .apb_paddr_i       (apb_paddr),
      .apb_pwdata_i      (apb_pwdata),
      .apb_pstrb_i       (apb_pstrb),
      .apb_pprot_i       (apb_pprot),
      .apb_pready_o      (apb_pready),
      .apb_prdata_o      (apb_prdata),
      .apb_pslverr_o     (apb_pslverr),
      .irq_o             (irq),
      .tx_client_tvalid_i(tx_client_tvalid),
      .tx_client_tdata_i (tx_client_tdata),
      .tx_client_tready_o(tx_client_tready),
      .tx_line_valid_o   (tx_line_valid),
      .tx_line_data_o    (tx_line_data),
      .rx_line_valid_i   (rx_line_valid),
      .rx_line_data_i    (rx_line_data),
      .rx_client_tvalid_o(rx_client_tvalid),
      .rx_client_tdata_o (rx_client_tdata),
      .rx_client_tuser_o (rx_client_tuser),
      .rx_client_tlast_o (rx_client_tlast)
  );

  // Switch sequence placement
  typedef struct {
    longint code_delay;
    longint switch_offset;
  } phase_t;

  // Register table row
  typedef struct {
    logic [PLM_APB_AW-1:0] address;
    logic [31:0]           value;
    bit                    read_only;
  } reg_entry_t;

  // Test state
  string           test_name = "";
  int unsigned     seed = 1;
  longint unsigned random_state = 64'h1;
  longint          max_edges = 200000;
  longint          tx_start = NEVER;
  longint          tx_hold_from = 0;
  bit              expect_tready = 1'b0;
  longint          expect_accept_at = NEVER;
  longint          last_done = 0;
  logic            last_error = 1'b0;

  // Stop at the first testbench-side failure
  function automatic void fail(string what);
    $display("TEST FAILED: %s (test %s, seed %0d, edge %0d)", what, test_name, seed, edge_count);
    u_trace.flush();
    $fatal(1, "%s", what);
  endfunction

  function automatic void check_value(string what, logic [31:0] seen, logic [31:0] expected);
    if (seen !== expected) begin
      fail($sformatf("%s: expected %08h, seen %08h", what, expected, seen));
    end
  endfunction

  // Derive frame timing from the reset end
  function automatic longint frame_at(longint at_edge);
    return (at_edge - tx_start) / FRAME_EDGES;
  endfunction

  function automatic longint commit_edge(longint frame);
    return tx_start + frame * FRAME_EDGES;
  endfunction

  function automatic longint frame_end_edge(longint frame);
    return commit_edge(frame) + COMMIT_LEAD + FRAME_EDGES - 1;
  endfunction

  function automatic longint random_offset(longint low, longint high);
    return low + longint'(random_below(random_state, int'(high - low + 1)));
  endfunction

  // Wait until the thread runs just after the given edge
  task automatic wait_edge(longint target);
    while (longint'(edge_count) < target) @(posedge clk);
  endtask

  // Access registers
  task automatic write_reg(logic [PLM_APB_AW-1:0] address, logic [31:0] data);
    u_apb.apb_write(address, data, last_error, last_done);
  endtask

  task automatic read_reg(logic [PLM_APB_AW-1:0] address, output logic [31:0] data);
    u_apb.apb_read(address, data, last_error, last_done);
  endtask

  task automatic read_only(logic [PLM_APB_AW-1:0] address);
    logic [31:0] data;
    read_reg(address, data);
  endtask

  // Complete a write exactly at the given edge
  task automatic write_at(longint done_edge, logic [PLM_APB_AW-1:0] address, logic [31:0] data);
    if (longint'(edge_count) > done_edge - 2) begin
      fail($sformatf("write to %03h cannot complete at edge %0d", address, done_edge));
    end
    wait_edge(done_edge - 2);
    write_reg(address, data);
    if (last_done != done_edge) begin
      fail($sformatf(
           "write to %03h completed at edge %0d, wanted %0d", address, last_done, done_edge));
    end
  endtask

  task automatic read_at(longint done_edge, logic [PLM_APB_AW-1:0] address);
    wait_edge(done_edge - 2);
    read_only(address);
  endtask

  // Read TX_STATUS at random points until the given edge
  task automatic run_until(longint end_edge);
    longint next;
    forever begin
      next = longint'(edge_count) + random_offset(60, 400);
      if (next >= end_edge) break;
      read_at(next, PLM_REG_TX_STATUS);
    end
    wait_edge(end_edge);
  endtask

  // Power up, leaving room for an access right after the reset
  task automatic power_on();
    longint reset_end;
    u_clock.power_on_reset();
    repeat (RESET_EDGES) @(posedge clk);
    u_clock.release_reset(reset_end);
    tx_start = reset_end;
    $display("[%0d] reset ends at edge %0d", edge_count, reset_end);
  endtask

  // Hold the transmitter in soft reset
  task automatic soft_reset_on();
    write_reg(PLM_REG_CTRL, CTRL_TX_RESET);
    tx_hold_from = last_done + 1;
    tx_start = NEVER;
    $display("[%0d] transmit soft reset set", last_done);
  endtask

  task automatic soft_reset_off();
    write_reg(PLM_REG_CTRL, 32'h0);
    tx_start = last_done + 1;
    $display("[%0d] transmit soft reset cleared, frame 0 commits at edge %0d", last_done, tx_start);
  endtask

  // Start the transmitter in the given code through a soft reset
  task automatic start_in_code(plm_code_e code);
    soft_reset_on();
    write_reg(PLM_REG_TX_CODE_NEXT, 32'(code));
    soft_reset_off();
  endtask

  // Pulse rst_ni, low for the given number of sampled edges
  task automatic hard_reset_pulse(int unsigned low_edges, output longint reset_end);
    longint first_low;
    u_clock.assert_reset(first_low);
    tx_hold_from = first_low;
    tx_start = NEVER;
    repeat (low_edges - 1) @(posedge clk);
    u_clock.release_reset(reset_end);
    tx_start = reset_end;
    $display("[%0d] rst_ni low from edge %0d, reset ends at edge %0d", edge_count, first_low,
             reset_end);
  endtask

  // Arm a switch to the given code with a target frames_ahead after the committing frame
  task automatic arm_switch(plm_code_e code, longint frames_ahead, output longint target);
    longint committing;
    write_reg(PLM_REG_TX_CODE_NEXT, 32'(code));
    committing = frame_at(longint'(edge_count) + 2) + 1;
    target = (committing + frames_ahead) % FRAME_COUNT_WRAP;
    write_reg(PLM_REG_TX_SWITCH_AT, 32'(target));
    $display("[%0d] switch to code %0d armed, committing frame %0d, target frame %0d", last_done,
             code, committing, target);
    read_only(PLM_REG_TX_STATUS);
  endtask

  function automatic logic [31:0] inject_value(int unsigned row, int unsigned col);
    return (32'(1) << INJECT_ARM) | (32'(col) << INJECT_COL_LSB) | 32'(row);
  endfunction

  // Finish with the end marker
  task automatic end_test();
    @(negedge clk);
    u_trace.close();
    $display("[%0d] %0d client words accepted, %0d line words seen", edge_count - 1,
             u_source.accepted_words, u_line_monitor.line_words);
    $display("TEST PASSED");
    $finish;
  endtask

  // Check port timing and run the watchdog
  always @(posedge clk) begin
    automatic longint now = longint'(edge_count);

    if (!rst_n && (apb_pready || tx_client_tready || tx_line_valid || rx_client_tvalid || irq)) begin
      fail("an output is high while rst_ni is low");
    end

    if (now >= tx_hold_from && now < tx_start) begin
      if (tx_client_tready) fail("tx_client_tready_o is high while the transmitter is in reset");
      if (tx_line_valid) fail("tx_line_valid_o is high while the transmitter is in reset");
    end else if (now >= tx_start && now < tx_start + COMMIT_LEAD) begin
      if (tx_line_valid) begin
        fail($sformatf("tx_line_valid_o is high before edge %0d", tx_start + COMMIT_LEAD));
      end
    end else if (now >= tx_start + COMMIT_LEAD && !tx_line_valid) begin
      fail($sformatf("tx_line_valid_o is low, line started at edge %0d", tx_start + COMMIT_LEAD));
    end

    if (expect_tready && now > tx_start && !tx_client_tready) begin
      fail("the steady client is held off by tx_client_tready_o");
    end

    if (now == expect_accept_at && !(tx_client_tvalid && tx_client_tready)) begin
      fail($sformatf(
           "no client word accepted at edge %0d (tvalid %0d, tready %0d)",
           now,
           tx_client_tvalid,
           tx_client_tready
           ));
    end

    if (now >= tx_start && (now - tx_start) % FRAME_EDGES == 0) begin
      $display("[%0d] frame %0d commits", now, frame_at(now));
    end

    if (now >= max_edges) fail($sformatf("watchdog after %0d edges", max_edges));
  end

  // Hold a word until it is taken
  logic client_waiting;
  assign client_waiting = tx_client_tvalid && !tx_client_tready;
  `PLM_RESET_AGE(reset_age_q, clk, rst_n)

  `PLM_ASSERT(client_stable, clk, rst_n, `PLM_RESET_HELD(reset_age_q, 1) && $past(client_waiting)
                                         |-> $stable(tx_client_tdata))

  // Test sequences
  `include "tb_top_tests.svh"
  `include "tb_top_rx_tests.svh"
  `include "tb_top_link_tests.svh"
  `include "tb_top_ctrl_tests.svh"
  `include "tb_top_cover_tests.svh"
  `include "tb_top_dense_tests.svh"

  // Run the named transmit test, found stays low for other names
  task automatic run_tx_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "tx_t3_saturate": test_saturate(PLM_CODE_T3);
      "tx_t4_saturate": test_saturate(PLM_CODE_T4);
      "tx_t3_gaps": test_gaps(PLM_CODE_T3);
      "tx_t4_gaps": test_gaps(PLM_CODE_T4);
      "tx_steady_200g": test_steady();
      "tx_align_payload": test_align_payload();
      "tx_switch_t3_t4": test_switch(PLM_CODE_T3, PLM_CODE_T4);
      "tx_switch_t4_t3": test_switch(PLM_CODE_T4, PLM_CODE_T3);
      "tx_switch_phases": test_switch_phases();
      "tx_refuse": test_refuse();
      "tx_inject": test_inject();
      "regs_reset": test_regs_reset();
      "tx_soft_reset": test_soft_reset();
      "tx_hard_reset": test_hard_reset();
      default: found = 1'b0;
    endcase
  endtask

  // Run the named receive test, found stays low for other names
  task automatic run_rx_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "rx_t3_clean": test_rx_clean(PLM_CODE_T3);
      "rx_t4_clean": test_rx_clean(PLM_CODE_T4);
      "rx_t4_offset": test_rx_offset(PLM_CODE_T4);
      "rx_t3_ber": test_rx_ber(PLM_CODE_T3, 2.0e-3);
      "rx_t4_ber": test_rx_ber(PLM_CODE_T4, 3.0e-3);
      "rx_passes_change": test_rx_passes_change();
      "rx_align_payload": test_rx_align_payload();
      "rx_soft_reset": test_rx_soft_reset();
      "rx_burst": test_rx_burst();
      default: found = 1'b0;
    endcase
  endtask

  // Each test group answers in a process of its own. Verilator inlines every
  // task into the process that calls it, and one process holding all tests
  // made a single function that took the compiler over ten minutes.
  localparam int unsigned TestGroups = 6;
  bit groups_go = 1'b0;
  int unsigned groups_answered = 0;
  bit test_done = 1'b0;

  function automatic void answer(bit found);
    if (found) test_done = 1'b1;
    groups_answered++;
  endfunction

  initial begin : tx_group
    bit found;
    wait (groups_go);
    run_tx_test(test_name, found);
    answer(found);
  end

  initial begin : rx_group
    bit found;
    wait (groups_go);
    run_rx_test(test_name, found);
    answer(found);
  end

  initial begin : link_group
    bit found;
    wait (groups_go);
    run_link_test(test_name, found);
    answer(found);
  end

  initial begin : ctrl_group
    bit found;
    wait (groups_go);
    run_ctrl_test(test_name, found);
    answer(found);
  end

  initial begin : cover_group
    bit found;
    wait (groups_go);
    run_cover_test(test_name, found);
    answer(found);
  end

  initial begin : dense_group
    bit found;
    wait (groups_go);
    run_dense_test(test_name, found);
    answer(found);
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = random_seed(seed, 64'h5EED);
    u_apb.configure(seed);
    u_source.configure(seed);
    u_channel.configure(seed);
    u_trace.open(test_name, seed);
    $display("[0] test %s, seed %0d", test_name, seed);

    power_on();
    groups_go = 1'b1;
    wait (test_done || groups_answered == TestGroups);
    if (!test_done) fail($sformatf("unknown test '%s'", test_name));
    end_test();
  end

endmodule
