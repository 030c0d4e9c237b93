// Syndrome store bank

`include "plm_assert.svh"

module plm_syn_bank
  import plm_pkg::*;
  import plm_rx_decode_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  plm_code_e                                     pair_code_i    [  PLM_PAIR_SLOTS],
    input  logic                                          clear_i,
    input  plm_pair_slot_t                                clear_slot_i,
    input  logic                                          issue_i,
    input  plm_store_key_t                                issue_key_i,
    output plm_syn_t                                      issue_data_o,
    input  plm_bank_op_t                                  writeback_i,
    input  plm_bank_op_t                                  arrive_i,
    input  plm_bank_op_t                                  push_i         [PLM_ROUTER_SLOTS],
    output logic                                          push_ready_o,
    input  plm_pair_slot_t                                summary_slot_i,
    output logic           [$clog2(PLM_STORE_ROWS+1)-1:0] summary_count_o,
    output logic                                          clear_nonzero_o,
    output logic                                          idle_o
);

  localparam int unsigned Depth = PLM_QUEUE_DEPTH;
  localparam int unsigned Pushes = PLM_ROUTER_SLOTS;
  localparam int unsigned FillW = $clog2(Depth + 1);
  localparam int unsigned IndexW = $clog2(Depth);

  typedef logic [PLM_STORE_ADDR_W-1:0] addr_t;
  typedef logic [FillW-1:0] fill_t;

  typedef struct packed {
    logic           valid;
    logic           writeback;
    logic           arrival;
    plm_store_key_t key;
    plm_syn_t       value;
  } stage_t;

  function automatic addr_t key_addr(plm_store_key_t key);
    return addr_t'(key.slot) * addr_t'(PLM_STORE_ROWS) + addr_t'(key.row);
  endfunction

  // Entry state
  logic [PLM_PAIR_SLOTS-1:0][PLM_STORE_ROWS-1:0] written_q;
  logic [PLM_PAIR_SLOTS-1:0][PLM_STORE_ROWS-1:0] nonzero_q;

  // Store pipeline, bypass and arrival register
  stage_t stage_q;
  stage_t stage_d;
  plm_bank_op_t last_q;
  plm_bank_op_t last_d;
  plm_bank_op_t arrive_q;
  plm_store_key_t issue_key_q;
  plm_syn_t issue_taken_q;
  plm_syn_t issue_taken_d;

  // Update queue in age order from entry 0
  logic [Depth-1:0] queue_valid_q;
  logic [Depth-1:0] queue_valid_d;
  plm_store_key_t queue_key_q[Depth];
  plm_store_key_t queue_key_d[Depth];
  plm_syn_t queue_value_q[Depth];
  plm_syn_t queue_value_d[Depth];

  logic serve_arrival;
  logic serve_head;
  logic read_en;
  addr_t read_addr;
  plm_syn_t read_data;
  plm_syn_t write_old;
  plm_syn_t write_new;

  // Grant the read port and the pipeline entry
  assign serve_arrival = arrive_q.valid && !issue_i && !writeback_i.valid;
  assign serve_head = queue_valid_q[0] && !issue_i && !writeback_i.valid && !serve_arrival;
  // Keep the macro idle in reset
  // A soft reset that is high at power-up never falls, so the flops clear only at
  // the first edge and would otherwise present random enables and addresses there.
  assign read_en = rst_ni && (issue_i || serve_arrival || serve_head);

  always_comb begin
    if (issue_i) begin
      read_addr = key_addr(issue_key_i);
    end else if (serve_arrival) begin
      read_addr = key_addr(arrive_q.key);
    end else begin
      read_addr = key_addr(queue_key_q[0]);
    end
  end

  always_comb begin
    stage_d = '0;
    if (writeback_i.valid) begin
      stage_d.valid = 1'b1;
      stage_d.writeback = 1'b1;
      stage_d.key = writeback_i.key;
      stage_d.value = writeback_i.value;
    end else if (serve_arrival) begin
      stage_d.valid = 1'b1;
      stage_d.arrival = 1'b1;
      stage_d.key = arrive_q.key;
      stage_d.value = arrive_q.value;
    end else if (serve_head) begin
      stage_d.valid = 1'b1;
      stage_d.key   = queue_key_q[0];
      stage_d.value = queue_value_q[0];
    end
  end

  plm_ram_1r1w #(
      .DEPTH(PLM_STORE_DEPTH),
      .WIDTH($bits(plm_syn_t))
  ) u_ram (
      .clk_i       (clk_i),
      .write_en_i  (rst_ni && stage_q.valid),
      .write_addr_i(key_addr(stage_q.key)),
      .write_data_i(write_new),
      .read_en_i   (read_en),
      .read_addr_i (read_addr),
      .read_data_o (read_data)
  );

  // Merge the old word with the write of the previous cycle
  // The RAM returns the old word for an address written at the read edge, so the last
  // write is the only one a read can miss.
  always_comb begin
    write_old = written_q[stage_q.key.slot][stage_q.key.row] ? read_data : '0;
    if (last_q.valid && last_q.key == stage_q.key) write_old = last_q.value;
    write_new = stage_q.writeback ? stage_q.value : write_old ^ stage_q.value;
  end

  always_comb begin
    last_d = '0;
    last_d.valid = stage_q.valid;
    last_d.key = stage_q.key;
    last_d.value = write_new;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      last_q <= '0;
      issue_key_q <= '0;
      issue_taken_q <= '0;
    end else begin
      stage_q <= stage_d;
      last_q <= last_d;
      issue_key_q <= issue_key_i;
      issue_taken_q <= issue_taken_d;
    end
  end

  // Track written and nonzero entries, clear a slot in one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      nonzero_q <= '0;
    end else begin
      if (stage_q.valid) begin
        written_q[stage_q.key.slot][stage_q.key.row] <= 1'b1;
        nonzero_q[stage_q.key.slot][stage_q.key.row] <= syn_nonzero(
            write_new, pair_code_i[stage_q.key.slot]
        );
      end
      if (clear_i) begin
        written_q[clear_slot_i] <= '0;
        nonzero_q[clear_slot_i] <= '0;
      end
    end
  end

  // Return the issue read with its bypass and the queued deltas it took
  always_comb begin
    plm_syn_t stored;
    stored = written_q[issue_key_q.slot][issue_key_q.row] ? read_data : '0;
    if (last_q.valid && last_q.key == issue_key_q) stored = last_q.value;
    issue_data_o = stored ^ issue_taken_q;
  end

  // Hold one arrival until the read port and pipeline entry are free
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_q <= '0;
    end else if (arrive_i.valid) begin
      arrive_q <= arrive_i;
    end else if (serve_arrival) begin
      arrive_q.valid <= 1'b0;
    end
  end

  // Take queued deltas of the issued entry
  logic [Depth-1:0] take;
  logic [Depth-1:0] keep;
  logic [Depth-1:0][IndexW-1:0] position;
  fill_t fill;
  fill_t kept;

  always_comb begin
    issue_taken_d = '0;
    fill = '0;
    kept = '0;
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      take[entry] = issue_i && queue_valid_q[entry] && queue_key_q[entry] == issue_key_i;
      if (take[entry]) issue_taken_d = issue_taken_d ^ queue_value_q[entry];
      keep[entry] = queue_valid_q[entry] && !take[entry] && !(entry == 0 && serve_head);
      position[entry] = IndexW'(kept);
      fill = fill + fill_t'(queue_valid_q[entry]);
      kept = kept + fill_t'(keep[entry]);
    end
  end

  // Accept all router updates of the cycle or none
  fill_t push_count;
  logic  push_accept;

  always_comb begin
    push_count = '0;
    for (int unsigned slot = 0; slot < Pushes; slot++) begin
      push_count = push_count + fill_t'(push_i[slot].valid);
    end
  end

  assign push_ready_o = push_count <= fill_t'(Depth) - fill;
  assign push_accept  = push_ready_o;

  // Merge pushes into later entries or earlier pushes, never into the head
  logic [Pushes-1:0][Depth-1:0] merge_entry;
  logic [Pushes-1:0][Pushes-1:0] merge_push;
  logic [Pushes-1:0] append;
  logic [Pushes-1:0][FillW-1:0] append_index;

  always_comb begin
    fill_t appended;
    appended = kept;
    merge_entry = '0;
    merge_push = '0;
    append = '0;
    append_index = '0;
    for (int unsigned slot = 0; slot < Pushes; slot++) begin
      if (push_accept && push_i[slot].valid) begin
        for (int unsigned entry = 1; entry < Depth; entry++) begin
          merge_entry[slot][entry] = keep[entry] && queue_key_q[entry] == push_i[slot].key;
        end
        for (int unsigned earlier = 0; earlier < slot; earlier++) begin
          merge_push[slot][earlier] = append[earlier] && push_i[earlier].key == push_i[slot].key;
        end
        if (merge_entry[slot] == '0 && merge_push[slot] == '0) begin
          append[slot] = 1'b1;
          append_index[slot] = appended;
          appended = appended + 1'b1;
        end
      end
    end
  end

  // Compact the kept entries and place the pushes behind them
  always_comb begin
    for (int unsigned target = 0; target < Depth; target++) begin
      queue_valid_d[target] = 1'b0;
      queue_key_d[target]   = '0;
      queue_value_d[target] = '0;
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        if (keep[entry] && position[entry] == IndexW'(target)) begin
          queue_valid_d[target] = 1'b1;
          queue_key_d[target]   = queue_key_q[entry];
          queue_value_d[target] = queue_value_q[entry];
          for (int unsigned slot = 0; slot < Pushes; slot++) begin
            if (merge_entry[slot][entry]) begin
              queue_value_d[target] = queue_value_d[target] ^ push_i[slot].value;
            end
          end
        end
      end
      for (int unsigned slot = 0; slot < Pushes; slot++) begin
        if (append[slot] && append_index[slot] == FillW'(target)) begin
          queue_valid_d[target] = 1'b1;
          queue_key_d[target]   = push_i[slot].key;
          queue_value_d[target] = push_i[slot].value;
          for (int unsigned later = 0; later < Pushes; later++) begin
            if (merge_push[later][slot]) begin
              queue_value_d[target] = queue_value_d[target] ^ push_i[later].value;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_valid_q <= '0;
    end else begin
      queue_valid_q <= queue_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    queue_key_q   <= queue_key_d;
    queue_value_q <= queue_value_d;
  end

  // Count nonzero entries of the summarised slot
  always_comb begin
    summary_count_o = '0;
    for (int unsigned row = 0; row < PLM_STORE_ROWS; row++) begin
      summary_count_o = summary_count_o +
          $bits(summary_count_o)'(written_q[summary_slot_i][row] && nonzero_q[summary_slot_i][row]);
    end
  end

  // Look at the slot to be cleared before it is cleared
  assign clear_nonzero_o = |(written_q[clear_slot_i] & nonzero_q[clear_slot_i]);

  assign idle_o = queue_valid_q == '0 && !(stage_q.valid && !stage_q.arrival);

  // Queue and arrival invariants
  logic [Pushes-1:0] push_hits_issue;
  logic [Pushes-1:0] push_merges_twice;

  always_comb begin
    for (int unsigned slot = 0; slot < Pushes; slot++) begin
      push_hits_issue[slot]   = issue_i && push_i[slot].valid && push_i[slot].key == issue_key_i;
      push_merges_twice[slot] = (merge_entry[slot] & (merge_entry[slot] - 1'b1)) != '0;
    end
  end

  `PLM_ASSERT(ArrivalNeverWaitsTwice, clk_i, rst_ni,
              !(arrive_i.valid && arrive_q.valid && !serve_arrival))
  `PLM_ASSERT(ArrivalNotIssued, clk_i, rst_ni,
              !(issue_i && arrive_q.valid && arrive_q.key == issue_key_i))
  `PLM_ASSERT(PushNotIssued, clk_i, rst_ni, push_hits_issue == '0)
  `PLM_ASSERT(PushMergesOnce, clk_i, rst_ni, push_merges_twice == '0)
  `PLM_ASSERT(QueueCompact, clk_i, rst_ni, $onehot0(queue_valid_q + 1'b1))
  `PLM_ASSERT(ClearNotWritten, clk_i, rst_ni,
              !(clear_i && stage_q.valid && stage_q.key.slot == clear_slot_i))
  `PLM_ASSERT(
      KeyInRange, clk_i, rst_ni,
      stage_q.valid |-> 32'(stage_q.key.row) < PLM_STORE_ROWS && 32'(stage_q.key.slot) < PLM_PAIR_SLOTS)

endmodule
