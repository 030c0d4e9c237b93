// Store bank proof harness

`include "plm_assert.svh"

module plm_syn_bank_props
  import plm_pkg::*;
  import plm_rx_decode_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 8,
    parameter int unsigned WRITES = 2,
    parameter int unsigned INFLIGHT = 2,
    parameter int unsigned ROOM_MARK = 4
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                clear_i,
    input plm_pair_slot_t                      clear_slot_i,
    input logic                                issue_i,
    input plm_store_key_t                      issue_key_i,
    input plm_bank_op_t                        writeback_i,
    input logic                                writeback_plain_i,
    input plm_bank_op_t                        arrive_i,
    input plm_bank_op_t   [   PLM_ROUTE_K-1:0] upd_i,
    input plm_code_e      [PLM_PAIR_SLOTS-1:0] pair_code_i,
    input logic                                summary_draining_i,
    input plm_store_key_t                      watch_key_i
);

  plm_bank_op_t upd[PLM_ROUTE_K];
  plm_code_e pair_code[PLM_PAIR_SLOTS];
  plm_syn_t issue_data;
  logic issue_merged;
  logic room;
  logic [PLM_STORE_ROWS-1:0] summary_nonzero;
  logic [PLM_PAIR_SLOTS-1:0] slot_idle;
  logic idle;

  always_comb begin
    for (int port = 0; port < PLM_ROUTE_K; port++) upd[port] = upd_i[port];
    for (int slot = 0; slot < PLM_PAIR_SLOTS; slot++) pair_code[slot] = pair_code_i[slot];
  end

  plm_syn_bank #(
      .FIFO_DEPTH(FIFO_DEPTH),
      .WRITES    (WRITES),
      .INFLIGHT  (INFLIGHT),
      .ROOM_MARK (ROOM_MARK)
  ) u_bank (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .clear_slot_i      (clear_slot_i),
      .issue_i           (issue_i),
      .issue_key_i       (issue_key_i),
      .issue_data_o      (issue_data),
      .issue_merged_o    (issue_merged),
      .writeback_i       (writeback_i),
      .writeback_plain_i (writeback_plain_i),
      .arrive_i          (arrive_i),
      .upd_i             (upd),
      .upd_room_o        (room),
      .upd_level_o       (),
      .pair_code_i       (pair_code),
      .summary_draining_i(summary_draining_i),
      .summary_nonzero_o (summary_nonzero),
      .slot_idle_o       (slot_idle),
      .idle_o            (idle)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Fill the write ports from port 0 up, only while the room flag was high in this cycle or one
  // of the last INFLIGHT - 1, and with keys inside the store
  logic [INFLIGHT-1:0] room_seen_q;
  logic write_allowed;
  logic [PLM_ROUTE_K-1:0] port_valid;
  logic [PLM_ROUTE_K-1:0] port_row_out_of_range;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) room_seen_q <= '0;
    else room_seen_q <= {room_seen_q[INFLIGHT-2:0], room};
  end

  assign write_allowed = room || room_seen_q[INFLIGHT-2:0] != '0;

  always_comb begin
    for (int port = 0; port < PLM_ROUTE_K; port++) begin
      port_valid[port] = upd_i[port].valid;
      port_row_out_of_range[port] = upd_i[port].valid && 32'(upd_i[port].key.row) >= PLM_STORE_ROWS;
    end
  end

  // Carry two value bits only, because the bank moves values without looking at them
  localparam plm_syn_t ValueBits = plm_syn_t'(3);

  logic [PLM_ROUTE_K-1:0] port_value_wide;

  always_comb begin
    for (int port = 0; port < PLM_ROUTE_K; port++) begin
      port_value_wide[port] = (upd_i[port].value & ~ValueBits) != '0;
    end
  end

  `PLM_ASSUME(UpdateValueNarrow, clk_i, rst_ni, port_value_wide == '0)

  // Address rows 0 and 1 of slots 0 and 1 only, so that four keys collide often
  function automatic logic in_corner(plm_store_key_t key);
    return 32'(key.slot) < 2 && 32'(key.row) < 2;
  endfunction

  logic [PLM_ROUTE_K-1:0] port_outside_corner;

  always_comb begin
    for (int port = 0; port < PLM_ROUTE_K; port++) begin
      port_outside_corner[port] = upd_i[port].valid && !in_corner(upd_i[port].key);
    end
  end

  `PLM_ASSUME(UpdateInCorner, clk_i, rst_ni, port_outside_corner == '0)
  `PLM_ASSUME(ArrivalInCorner, clk_i, rst_ni, !arrive_i.valid || in_corner(arrive_i.key))
  `PLM_ASSUME(WritebackInCorner, clk_i, rst_ni, !writeback_i.valid || in_corner(writeback_i.key))
  `PLM_ASSUME(IssueInCorner, clk_i, rst_ni, !issue_i || in_corner(issue_key_i))
  `PLM_ASSUME(UpdateUnderRoom, clk_i, rst_ni, port_valid == '0 || write_allowed)
  `PLM_ASSUME(UpdatePortsPacked, clk_i, rst_ni, port_valid == PLM_ROUTE_K'((1 << $clog2
              (32'(port_valid) + 1)) - 1))
  `PLM_ASSUME(SparePortsUnused, clk_i, rst_ni, (port_valid >> WRITES) == '0)
  `PLM_ASSUME(UpdateKeyInRange, clk_i, rst_ni, port_row_out_of_range == '0)
  `PLM_ASSUME(ArrivalKeyInRange, clk_i, rst_ni,
              !arrive_i.valid || 32'(arrive_i.key.row) < PLM_STORE_ROWS)
  `PLM_ASSUME(WritebackKeyInRange, clk_i, rst_ni,
              !writeback_i.valid || 32'(writeback_i.key.row) < PLM_STORE_ROWS)
  `PLM_ASSUME(IssueKeyInRange, clk_i, rst_ni, !issue_i || 32'(issue_key_i.row) < PLM_STORE_ROWS)

  // Present an arrival or a write-back only when its register is free or served
  `PLM_ASSUME(ArrivalNeverLost, clk_i, rst_ni,
              !(arrive_i.valid && u_bank.arrive_valid_q && !u_bank.serve_arrival))
  `PLM_ASSUME(WritebackNeverLost, clk_i, rst_ni,
              !(writeback_i.valid && u_bank.writeback_valid_q && !u_bank.serve_writeback))

  // Send no router update of the entry being read
  logic [PLM_ROUTE_K-1:0] port_issue_key;

  always_comb begin
    for (int port = 0; port < PLM_ROUTE_K; port++) begin
      port_issue_key[port] = issue_i && upd_i[port].valid && upd_i[port].key == issue_key_i;
    end
  end

  `PLM_ASSUME(IssueNoRouterWrite, clk_i, rst_ni, port_issue_key == '0)

  // Write back plainly only the watched entry, after a read of it that took in no update and
  // with no update, arrival or write-back of it sent since, and send none while it waits
  plm_store_key_t watch_key;
  logic [PLM_ROUTE_K-1:0] port_watch_key;
  logic watch_sent;
  logic watch_issued_q;
  logic watch_clean_q;
  logic watch_plain_waits;

  always_comb begin
    for (int port = 0; port < PLM_ROUTE_K; port++) begin
      port_watch_key[port] = upd_i[port].valid && upd_i[port].key == watch_key;
    end
    watch_sent = port_watch_key != '0 || (arrive_i.valid && arrive_i.key == watch_key) ||
        (writeback_i.valid && writeback_i.key == watch_key);
  end

  assign watch_plain_waits = u_bank.writeback_valid_q && u_bank.writeback_plain_q &&
      u_bank.writeback_q.key == watch_key;

  // Pick the watched key in the first cycle and hold it
  always_ff @(posedge clk_i) begin
    if (!started_q) watch_key <= watch_key_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_issued_q <= 1'b0;
      watch_clean_q  <= 1'b0;
    end else begin
      watch_issued_q <= issue_i && issue_key_i == watch_key;
      if (watch_sent) watch_clean_q <= 1'b0;
      else if (watch_issued_q) watch_clean_q <= !issue_merged;
    end
  end

  `PLM_ASSUME(
      PlainOnlyWatched, clk_i, rst_ni,
      !(writeback_i.valid && writeback_plain_i) || (writeback_i.key == watch_key && watch_clean_q && !watch_issued_q && port_watch_key == '0 && !(arrive_i.valid && arrive_i.key == watch_key)))
  `PLM_ASSUME(
      NothingBehindPlain, clk_i, rst_ni,
      !watch_plain_waits || (port_watch_key == '0 && !(arrive_i.valid && arrive_i.key == watch_key)))

  // Keep the watched entry out of the bank while its read stays clean
  logic [FIFO_DEPTH-1:0] fifo_watch_key;
  logic watch_held;
  logic watch_held_other;

  always_comb begin
    for (int entry = 0; entry < FIFO_DEPTH; entry++) begin
      fifo_watch_key[entry] = u_bank.fifo_valid_q[entry] && u_bank.fifo_q[entry].key == watch_key;
    end
    watch_held_other = fifo_watch_key != '0 ||
        (u_bank.arrive_valid_q && u_bank.arrive_q.key == watch_key) ||
        (u_bank.read_valid_q && u_bank.read_q.key == watch_key) ||
        (u_bank.write_valid_q && u_bank.write_q.key == watch_key);
    watch_held = watch_held_other ||
        (u_bank.writeback_valid_q && u_bank.writeback_q.key == watch_key);
  end

  `PLM_PROVE(WatchQuietWhileClean, clk_i, rst_ni, !watch_clean_q || !watch_held)
  `PLM_PROVE(WatchQuietBehindPlain, clk_i, rst_ni, !watch_plain_waits || !watch_held_other)

  `PLM_ASSUME(
      IssueNotWrittenBack, clk_i, rst_ni,
      !issue_i || !((u_bank.writeback_valid_q && u_bank.writeback_q.key == issue_key_i) || (writeback_i.valid && writeback_i.key == issue_key_i)))

  // Clear only an idle slot
  `PLM_ASSUME(
      ClearedSlotIdle, clk_i, rst_ni,
      !clear_i || (u_bank.count_q[clear_slot_i] == '0 && u_bank.count_d[clear_slot_i] == '0))

endmodule
