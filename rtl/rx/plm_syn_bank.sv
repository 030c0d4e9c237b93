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
  localparam int unsigned Groups = Pushes;
  localparam int unsigned GroupSize = Depth / Groups;
  localparam int unsigned FillW = $clog2(Depth + 1);
  localparam int unsigned IndexW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Pushes + 1);

  typedef logic [PLM_STORE_ADDR_W-1:0] addr_t;
  typedef logic [FillW-1:0] fill_t;
  typedef logic [IndexW-1:0] index_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [Pushes-1:0][CountW-1:0] counts_t;

  // Sort the ones to the low end in a bitonic network, so that bit k is set when more than k are
  function automatic logic [Pushes-1:0] sort_ones(logic [Pushes-1:0] bits);
    logic [Pushes-1:0] sorted;
    logic low;
    logic high;
    sorted = bits;
    for (int unsigned size = 2; size <= Pushes; size = size * 2) begin
      for (int unsigned stride = size / 2; stride > 0; stride = stride / 2) begin
        for (int unsigned index = 0; index < Pushes; index++) begin
          if ((index ^ stride) > index) begin
            low  = sorted[index];
            high = sorted[index^stride];
            if ((index & size) == 0) begin
              sorted[index] = low | high;
              sorted[index^stride] = low & high;
            end else begin
              sorted[index] = low & high;
              sorted[index^stride] = low | high;
            end
          end
        end
      end
    end
    return sorted;
  endfunction

  // Count the ones up to each position in a scan of log depth
  function automatic counts_t count_through(logic [Pushes-1:0] bits);
    counts_t sums;
    for (int unsigned index = 0; index < Pushes; index++) sums[index] = count_t'(bits[index]);
    for (int unsigned span = 1; span < Pushes; span = span * 2) begin
      for (int index = Pushes - 1; index >= int'(span); index--) begin
        sums[index] = sums[index] + sums[index-span];
      end
    end
    return sums;
  endfunction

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

  // Update queue, a pool of entries with one head that is served next
  logic [Depth-1:0] queue_valid_q;
  logic [Depth-1:0] queue_valid_d;
  plm_store_key_t queue_key_q[Depth];
  plm_store_key_t queue_key_d[Depth];
  plm_syn_t queue_value_q[Depth];
  plm_syn_t queue_value_d[Depth];
  index_t head_q;
  index_t head_d;
  plm_store_key_t head_key;
  plm_syn_t head_value;

  logic serve_arrival;
  logic serve_head;
  logic read_en;
  addr_t read_addr;
  plm_syn_t read_data;
  plm_syn_t write_old;
  plm_syn_t write_new;

  // Grant the read port and the pipeline entry
  assign serve_arrival = arrive_q.valid && !issue_i && !writeback_i.valid;
  assign head_key = queue_key_q[head_q];
  assign head_value = queue_value_q[head_q];
  assign serve_head = queue_valid_q[head_q] && !issue_i && !writeback_i.valid && !serve_arrival;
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
      read_addr = key_addr(head_key);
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
      stage_d.key   = head_key;
      stage_d.value = head_value;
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

  // Take queued deltas of the issued entry and retire the served head
  logic [Depth-1:0] take;
  logic [Depth-1:0] leave;
  logic [Depth-1:0] remain;

  always_comb begin
    issue_taken_d = '0;
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      take[entry] = issue_i && queue_valid_q[entry] && queue_key_q[entry] == issue_key_i;
      if (take[entry]) issue_taken_d = issue_taken_d ^ queue_value_q[entry];
      leave[entry] = take[entry] || (serve_head && head_q == IndexW'(entry));
    end
    remain = queue_valid_q & ~leave;
  end

  // Find the entry each push merges into, never the head
  // Only registered keys take part, so that the ready towards the shared enable stays short.
  logic [Pushes-1:0][Depth-1:0] merge_entry;
  logic [Pushes-1:0] append;

  always_comb begin
    for (int unsigned slot = 0; slot < Pushes; slot++) begin
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        merge_entry[slot][entry] = push_i[slot].valid && queue_valid_q[entry] &&
            head_q != IndexW'(entry) && queue_key_q[entry] == push_i[slot].key;
      end
      append[slot] = push_i[slot].valid && merge_entry[slot] == '0;
    end
  end

  // Find the first free entry of every group of entries
  // Each group takes at most one new update a cycle, so that ranks are counted over eight
  // groups rather than over every entry.
  logic [ Depth-1:0] first_free;
  logic [Groups-1:0] group_open;

  always_comb begin
    for (int unsigned group = 0; group < Groups; group++) begin
      logic seen;
      seen = 1'b0;
      for (int unsigned member = 0; member < GroupSize; member++) begin
        first_free[group*GroupSize+member] = !queue_valid_q[group*GroupSize+member] && !seen;
        seen = seen || !queue_valid_q[group*GroupSize+member];
      end
      group_open[group] = seen;
    end
  end

  // Accept all router updates of the cycle or none, counting only new entries
  // Entries that leave in this cycle are not reused before the next one.
  counts_t open_through;
  counts_t append_through;
  logic push_accept;

  assign open_through   = count_through(group_open);
  assign append_through = count_through(append);
  // Compare the two counts as sorted ones, which is shallower than a sum and a compare
  // The ready feeds the shared enable of the whole decode loop.
  assign push_ready_o   = (sort_ones(append) & ~sort_ones(group_open)) == '0;
  assign push_accept    = push_ready_o;

  // Merge into queued entries and write the n-th appended push into the n-th open group
  // An entry takes at most one push, a merge while it is queued or a new update while it is
  // free, so one select serves both.
  logic [Depth-1:0][Pushes-1:0] allocate;
  logic [Depth-1:0][Pushes-1:0] select;

  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      plm_store_key_t picked_key;
      plm_syn_t picked_value;
      picked_key   = '0;
      picked_value = '0;
      for (int unsigned slot = 0; slot < Pushes; slot++) begin
        allocate[entry][slot] = push_accept && append[slot] && first_free[entry] &&
            open_through[entry/GroupSize] == append_through[slot];
        select[entry][slot] = allocate[entry][slot] || (push_accept && merge_entry[slot][entry]);
        if (select[entry][slot]) begin
          picked_key   = picked_key | push_i[slot].key;
          picked_value = picked_value | push_i[slot].value;
        end
      end
      queue_valid_d[entry] = remain[entry] || allocate[entry] != '0;
      queue_key_d[entry]   = queue_valid_q[entry] ? queue_key_q[entry] : picked_key;
      queue_value_d[entry] = (queue_valid_q[entry] ? queue_value_q[entry] : '0) ^ picked_value;
    end
  end

  // Keep the head until it leaves, then take the lowest remaining entry
  // With nothing left the head waits on the lowest free entry, which is where the first
  // appended push goes.
  always_comb begin
    head_d = head_q;
    if (!remain[head_q]) begin
      head_d = '0;
      for (int entry = Depth - 1; entry >= 0; entry--) begin
        if (!queue_valid_q[entry]) head_d = IndexW'(entry);
      end
      if (remain != '0) begin
        for (int entry = Depth - 1; entry >= 0; entry--) begin
          if (remain[entry]) head_d = IndexW'(entry);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_valid_q <= '0;
      head_q <= '0;
    end else begin
      queue_valid_q <= queue_valid_d;
      head_q <= head_d;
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
  // The checking logic is left out of synthesis, where the assertions expand to nothing.
`ifndef SYNTHESIS
  logic [Pushes-1:0] push_hits_issue;
  logic [Pushes-1:0] push_merges_twice;
  logic [Pushes-1:0] push_repeats_key;
  logic [Depth-1:0] entry_repeats_key;
  logic [Depth-1:0] entry_takes_two;
  fill_t allocated_count;

  always_comb begin
    allocated_count = '0;
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      allocated_count = allocated_count + fill_t'(allocate[entry] != '0);
      entry_takes_two[entry] = !$onehot0(select[entry]);
    end
    for (int unsigned slot = 0; slot < Pushes; slot++) begin
      push_hits_issue[slot]   = issue_i && push_i[slot].valid && push_i[slot].key == issue_key_i;
      push_merges_twice[slot] = (merge_entry[slot] & (merge_entry[slot] - 1'b1)) != '0;
      push_repeats_key[slot]  = 1'b0;
      for (int unsigned earlier = 0; earlier < slot; earlier++) begin
        if (push_i[slot].valid && push_i[earlier].valid && push_i[slot].key == push_i[earlier].key)
          push_repeats_key[slot] = 1'b1;
      end
    end
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      entry_repeats_key[entry] = 1'b0;
      for (int unsigned earlier = 0; earlier < entry; earlier++) begin
        if (queue_valid_q[entry] && queue_valid_q[earlier] && head_q != IndexW'(entry) &&
            head_q != IndexW'(earlier) && queue_key_q[entry] == queue_key_q[earlier])
          entry_repeats_key[entry] = 1'b1;
      end
    end
  end

  `PLM_ASSERT(ArrivalNeverWaitsTwice, clk_i, rst_ni,
              !(arrive_i.valid && arrive_q.valid && !serve_arrival))
  `PLM_ASSERT(ArrivalNotIssued, clk_i, rst_ni,
              !(issue_i && arrive_q.valid && arrive_q.key == issue_key_i))
  `PLM_ASSERT(PushNotIssued, clk_i, rst_ni, push_hits_issue == '0)
  `PLM_ASSERT(PushMergesOnce, clk_i, rst_ni, push_merges_twice == '0)
  `PLM_ASSERT(PushKeysApart, clk_i, rst_ni, push_repeats_key == '0)
  `PLM_ASSERT(QueueKeysApart, clk_i, rst_ni, entry_repeats_key == '0)
  `PLM_ASSERT(HeadHeldWhileQueued, clk_i, rst_ni, queue_valid_q != '0 |-> queue_valid_q[head_q])
  `PLM_ASSERT(HeadStaysUntilLeft, clk_i, rst_ni,
              queue_valid_q[head_q] && !leave[head_q] |=> head_q == $past(head_q))
  `PLM_ASSERT(EveryAppendPlaced, clk_i, rst_ni,
              push_accept |-> allocated_count == fill_t'(append_through[Pushes-1]))
  `PLM_ASSERT(EntryTakesOnePush, clk_i, rst_ni, entry_takes_two == '0)
  `PLM_ASSERT(ReadyMatchesCounts, clk_i, rst_ni,
              push_ready_o == (append_through[Pushes-1] <= open_through[Groups-1]))
  `PLM_ASSERT(ClearNotWritten, clk_i, rst_ni,
              !(clear_i && stage_q.valid && stage_q.key.slot == clear_slot_i))
  `PLM_ASSERT_INIT(GroupsEven, Depth == Groups * GroupSize)
  `PLM_ASSERT(
      KeyInRange, clk_i, rst_ni,
      stage_q.valid |-> 32'(stage_q.key.row) < PLM_STORE_ROWS && 32'(stage_q.key.slot) < PLM_PAIR_SLOTS)
`endif

endmodule
