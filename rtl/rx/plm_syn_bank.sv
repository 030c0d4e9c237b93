// Syndrome store bank

`include "plm_assert.svh"

module plm_syn_bank
  import plm_pkg::*;
  import plm_rx_decode_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = PLM_UPD_FIFO_DEPTH,
    parameter int unsigned WRITES = PLM_STORE_K,
    parameter int unsigned INFLIGHT = PLM_STORE_INFLIGHT,
    parameter int unsigned ROOM_MARK = PLM_STORE_ROOM_MARK
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                clear_i,
    input  plm_pair_slot_t                      clear_slot_i,
    input  logic                                issue_i,
    input  plm_store_key_t                      issue_key_i,
    output plm_syn_t                            issue_data_o,
    output logic                                issue_merged_o,
    input  plm_bank_op_t                        writeback_i,
    input  logic                                writeback_plain_i,
    input  plm_bank_op_t                        arrive_i,
    input  plm_bank_op_t                        upd_i             [   PLM_ROUTE_K],
    output logic                                upd_room_o,
    output logic           [    PLM_LEVELS-1:0] upd_level_o,
    input  plm_code_e                           pair_code_i       [PLM_PAIR_SLOTS],
    input  logic                                summary_draining_i,
    output logic           [PLM_STORE_ROWS-1:0] summary_nonzero_o,
    output logic           [PLM_PAIR_SLOTS-1:0] slot_idle_o,
    output logic                                idle_o
);

  localparam int unsigned Macros = 2;
  localparam int unsigned RamAddrW = PLM_PAIR_SLOT_W - 1 + PLM_STORE_ROW_W;
  localparam int unsigned RamDepth = 1 << RamAddrW;
  localparam int unsigned RamWidth = $bits(plm_syn_t);
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned Depth = FIFO_DEPTH;
  localparam int unsigned Writes = WRITES;
  localparam int unsigned ColumnW = $clog2(Writes);
  localparam int unsigned Columns = 1 << ColumnW;
  localparam int unsigned PointerW = $clog2(Depth);
  localparam int unsigned FillW = $clog2(Depth + 1);
  localparam int unsigned WriteCountW = $clog2(Writes + 1);
  // Every slot counts its FIFO entries, the arrival and write-back registers and two stages
  localparam int unsigned PendingMax = Depth + 4;
  localparam int unsigned CountW = $clog2(PendingMax + 1);
  localparam int unsigned IncrementW = $clog2(Writes + 3);

  typedef logic [RamAddrW-1:0] ram_addr_t;
  typedef logic [PointerW-1:0] pointer_t;
  typedef logic [FillW-1:0] fill_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [WriteCountW-1:0] write_count_t;

  typedef struct packed {
    plm_store_key_t key;
    plm_syn_t       value;
  } entry_t;

  function automatic ram_addr_t ram_addr(plm_store_key_t key);
    return {key.slot[PLM_PAIR_SLOT_W-1:1], key.row};
  endfunction

  // Entry flags, a slot clears in one cycle
  // An entry whose flags are both low reads as zero, whether it was written since the clear or
  // not, so no separate written flag is kept.
  logic [PLM_PAIR_SLOTS-1:0][PLM_STORE_ROWS-1:0] low_nonzero_q;
  logic [PLM_PAIR_SLOTS-1:0][PLM_STORE_ROWS-1:0] seventh_nonzero_q;

  // Crossing-update FIFO, interleaved over one column per write port
  entry_t fifo_q[Depth];
  logic [Depth-1:0] fifo_valid_q;
  pointer_t write_ptr_q;
  pointer_t read_ptr_q;
  fill_t fill_q;
  logic room_q;
  logic [PLM_LEVELS-1:0] level_q;

  // Arrival and write-back registers
  // Only the valid flags are reset, the payload registers are read under them.
  logic arrive_valid_q;
  entry_t arrive_q;
  logic writeback_valid_q;
  logic writeback_plain_q;
  entry_t writeback_q;

  // Pipeline stages: read, merge, write, and the last write kept for the bypass
  logic read_valid_q;
  logic read_plain_q;
  entry_t read_q;
  logic write_valid_q;
  entry_t write_q;
  logic last_valid_q;
  entry_t last_q;

  // Issue side
  plm_store_key_t issue_key_q;
  plm_syn_t taken_q;
  logic taken_any_q;

  // Macro ports
  logic [Macros-1:0] read_en;
  ram_addr_t read_addr[Macros];
  plm_syn_t read_data[Macros];
  logic [Macros-1:0] write_en;

  // Grant the read ports, issue first
  logic [Macros-1:0] issue_port;
  entry_t head;
  logic head_valid;
  logic serve_writeback;
  logic serve_arrival;
  logic serve_head;
  logic read_valid_d;
  logic read_plain_d;
  entry_t read_d;

  assign head = fifo_q[read_ptr_q];
  assign head_valid = fifo_valid_q[read_ptr_q];

  always_comb begin
    for (int unsigned macro = 0; macro < Macros; macro++) begin
      issue_port[macro] = issue_i && issue_key_i.slot[0] == macro[0];
    end
    serve_writeback = writeback_valid_q &&
        (writeback_plain_q || !issue_port[writeback_q.key.slot[0]]);
    serve_arrival = arrive_valid_q && !serve_writeback && !issue_port[arrive_q.key.slot[0]];
    serve_head = head_valid && !serve_writeback && !serve_arrival && !issue_port[head.key.slot[0]];
  end

  always_comb begin
    read_valid_d = serve_writeback || serve_arrival || serve_head;
    read_plain_d = serve_writeback && writeback_plain_q;
    if (serve_writeback) begin
      read_d = writeback_q;
    end else if (serve_arrival) begin
      read_d = arrive_q;
    end else begin
      read_d = head;
    end
  end

  // Drive the macro ports
  // The enables leave out rst_ni, which reaches every flop and would bring its whole fanout
  // onto the macro pins. Reset clears the write stage and every source of a read but issue_i.
  always_comb begin
    for (int unsigned macro = 0; macro < Macros; macro++) begin
      read_en[macro] = issue_port[macro] ||
          (read_valid_d && !read_plain_d && read_d.key.slot[0] == macro[0]);
      read_addr[macro] = issue_port[macro] ? ram_addr(issue_key_i) : ram_addr(read_d.key);
      write_en[macro] = write_valid_q && write_q.key.slot[0] == macro[0];
    end
  end

  for (genvar macro = 0; macro < Macros; macro++) begin : g_macro
    plm_ram_1r1w #(
        .DEPTH      (RamDepth),
        .WIDTH      (RamWidth),
        .MACRO_DEPTH(RamDepth),
        .MACRO_WIDTH(MacroWidth)
    ) u_ram (
        .clk_i       (clk_i),
        .write_en_i  (write_en[macro]),
        .write_addr_i(ram_addr(write_q.key)),
        .write_data_i(write_q.value),
        .read_en_i   (read_en[macro]),
        .read_addr_i (read_addr[macro]),
        .read_data_o (read_data[macro])
    );
  end

  // Bypass the two writes a read can miss
  // The macro returns the old word for an address written at the read edge, and the word in
  // the write stage is written only at the next edge.
  function automatic plm_syn_t stored_value(plm_store_key_t key, plm_syn_t raw, logic nonzero,
                                            logic write_valid, entry_t write, logic last_valid,
                                            entry_t last);
    if (write_valid && write.key == key) return write.value;
    if (last_valid && last.key == key) return last.value;
    return nonzero ? raw : '0;
  endfunction

  // Merge the read word with the operation
  plm_syn_t merge_old;
  entry_t   write_d;

  always_comb begin
    merge_old = stored_value(
      read_q.key,
      read_data[read_q.key.slot[0]],
      low_nonzero_q[read_q.key.slot][read_q.key.row] ||
          seventh_nonzero_q[read_q.key.slot][read_q.key.row],
      write_valid_q,
      write_q,
      last_valid_q,
      last_q
    );
    write_d.key = read_q.key;
    write_d.value = read_plain_q ? read_q.value : merge_old ^ read_q.value;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q  <= 1'b0;
      write_valid_q <= 1'b0;
      last_valid_q  <= 1'b0;
    end else begin
      read_valid_q  <= read_valid_d;
      write_valid_q <= read_valid_q;
      last_valid_q  <= write_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_plain_q <= read_plain_d;
    read_q <= read_d;
    write_q <= write_d;
    last_q <= write_q;
  end

  // Track nonzero entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_nonzero_q <= '0;
      seventh_nonzero_q <= '0;
    end else begin
      if (write_valid_q) begin
        low_nonzero_q[write_q.key.slot][write_q.key.row] <=
            |{write_q.value.s5, write_q.value.s3, write_q.value.s1};
        seventh_nonzero_q[write_q.key.slot][write_q.key.row] <= |write_q.value.s7;
      end
      if (clear_i) begin
        low_nonzero_q[clear_slot_i] <= '0;
        seventh_nonzero_q[clear_slot_i] <= '0;
      end
    end
  end

  // Hold one arrival and one write-back until served
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_valid_q <= 1'b0;
      writeback_valid_q <= 1'b0;
    end else begin
      arrive_valid_q <= arrive_i.valid || (arrive_valid_q && !serve_arrival);
      writeback_valid_q <= writeback_i.valid || (writeback_valid_q && !serve_writeback);
    end
  end

  always_ff @(posedge clk_i) begin
    if (arrive_i.valid) begin
      arrive_q.key   <= arrive_i.key;
      arrive_q.value <= arrive_i.value;
    end
    if (writeback_i.valid) begin
      writeback_plain_q <= writeback_plain_i;
      writeback_q.key   <= writeback_i.key;
      writeback_q.value <= writeback_i.value;
    end
  end

  // Place write port n at the write pointer plus n
  // The router fills the ports from port 0 up, so every column takes one fixed port for each
  // value of the lower pointer bits.
  write_count_t write_count;
  logic [Columns-1:0] column_write;
  pointer_t column_position[Columns];
  entry_t column_entry[Columns];

  always_comb begin
    write_count = '0;
    for (int unsigned port = 0; port < Writes; port++) begin
      write_count = write_count + write_count_t'(upd_i[port].valid);
    end
    for (int unsigned column = 0; column < Columns; column++) begin
      logic [ColumnW-1:0] offset;
      offset = ColumnW'(column) - write_ptr_q[ColumnW-1:0];
      column_write[column] = 1'b0;
      column_entry[column] = '0;
      for (int unsigned port = 0; port < Writes; port++) begin
        if (offset == ColumnW'(port)) begin
          column_write[column] = upd_i[port].valid;
          column_entry[column] = {upd_i[port].key, upd_i[port].value};
        end
      end
      column_position[column] = write_ptr_q + pointer_t'(offset);
    end
  end

  // Write the new entries and free the served head
  logic [Depth-1:0] entry_write;

  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      entry_write[entry] = column_write[entry%Columns] &&
          column_position[entry%Columns][PointerW-1:ColumnW] == (PointerW - ColumnW)'(entry / Columns);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      if (entry_write[entry]) fifo_q[entry] <= column_entry[entry%Columns];
    end
  end

  fill_t fill_d;

  assign fill_d = fill_q + fill_t'(write_count) - fill_t'(serve_head);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_valid_q <= '0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      fill_q <= '0;
      room_q <= 1'b1;
      level_q <= '1;
    end else begin
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        if (entry_write[entry]) begin
          fifo_valid_q[entry] <= 1'b1;
        end else if (serve_head && read_ptr_q == pointer_t'(entry)) begin
          fifo_valid_q[entry] <= 1'b0;
        end
      end
      write_ptr_q <= write_ptr_q + pointer_t'(write_count);
      read_ptr_q <= read_ptr_q + pointer_t'(serve_head);
      fill_q <= fill_d;
      room_q <= fill_d <= fill_t'(Depth - ROOM_MARK);
      for (int unsigned level = 0; level < PLM_LEVELS; level++) begin
        level_q[level] <= fill_d <= fill_t'(plm_store_level_mark(level));
      end
    end
  end

  assign upd_room_o  = room_q;
  assign upd_level_o = level_q;

  // Mark the spare write ports, which the router leaves idle
  for (genvar port = Writes; port < PLM_ROUTE_K; port++) begin : g_spare
    logic unused_port;
    assign unused_port = ^upd_i[port];
  end

  // Take in every queued update of the issued entry
  // Entries stay queued and are applied later, which the write-back of the entry relies on.
  // Router writes in the read cycle are left out, because a pair is read only after every
  // group that can update it has retired (IssueNoRouterWrite).
  plm_syn_t taken;
  logic taken_any;

  always_comb begin
    taken = '0;
    taken_any = 1'b0;
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      if (fifo_valid_q[entry] && fifo_q[entry].key == issue_key_i) begin
        taken = taken ^ fifo_q[entry].value;
        taken_any = 1'b1;
      end
    end
    if (arrive_valid_q && arrive_q.key == issue_key_i) begin
      taken = taken ^ arrive_q.value;
      taken_any = 1'b1;
    end
    if (arrive_i.valid && arrive_i.key == issue_key_i) begin
      taken = taken ^ arrive_i.value;
      taken_any = 1'b1;
    end
  end

  // Register the key and the updates taken in every cycle, the store samples them after issue_i
  always_ff @(posedge clk_i) begin
    issue_key_q <= issue_key_i;
    taken_q <= taken;
    taken_any_q <= taken_any;
  end

  // Return the issued entry with the bypass and the updates taken in
  assign issue_data_o = taken_q ^ stored_value(
      issue_key_q,
      read_data[issue_key_q.slot[0]],
      low_nonzero_q[issue_key_q.slot][issue_key_q.row] ||
          seventh_nonzero_q[issue_key_q.slot][issue_key_q.row],
      write_valid_q,
      write_q,
      last_valid_q,
      last_q
  );
  assign issue_merged_o = taken_any_q;

  // Count queued and in-pipeline updates of every slot
  count_t [PLM_PAIR_SLOTS-1:0] count_q;
  count_t [PLM_PAIR_SLOTS-1:0] count_d;
  logic [PLM_PAIR_SLOTS-1:0] slot_idle_q;
  logic idle_q;

  always_comb begin
    for (int unsigned slot = 0; slot < PLM_PAIR_SLOTS; slot++) begin
      logic [IncrementW-1:0] increment;
      increment = IncrementW'(arrive_i.valid && arrive_i.key.slot == PLM_PAIR_SLOT_W'(slot)) +
          IncrementW'(writeback_i.valid && writeback_i.key.slot == PLM_PAIR_SLOT_W'(slot));
      for (int unsigned port = 0; port < Writes; port++) begin
        increment = increment +
            IncrementW'(upd_i[port].valid && upd_i[port].key.slot == PLM_PAIR_SLOT_W'(slot));
      end
      count_d[slot] = count_q[slot] + count_t'(increment) -
          count_t'(write_valid_q && write_q.key.slot == PLM_PAIR_SLOT_W'(slot));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      slot_idle_q <= '1;
      idle_q <= 1'b1;
    end else begin
      count_q <= count_d;
      for (int unsigned slot = 0; slot < PLM_PAIR_SLOTS; slot++) begin
        slot_idle_q[slot] <= count_d[slot] == '0;
      end
      idle_q <= count_d == '0;
    end
  end

  assign slot_idle_o = slot_idle_q;
  assign idle_o = idle_q;

  // Register the nonzero entries of one summarised slot under its code
  // Every bank keeps its own copy of the two slots, because one slot register for all banks
  // fans out to about a thousand selects. The departing slot is selected unless
  // summary_draining_i is high.
  plm_pair_slot_t departing_slot_q;
  plm_pair_slot_t draining_slot_q;
  plm_pair_slot_t summary_slot;
  logic [PLM_STORE_ROWS-1:0] summary_nonzero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      departing_slot_q <= '0;
      draining_slot_q  <= '0;
    end else if (clear_i) begin
      departing_slot_q <= pair_slot_add(clear_slot_i, PLM_DEPARTING_STEP);
      draining_slot_q  <= pair_slot_add(clear_slot_i, PLM_DRAINING_STEP);
    end
  end

  assign summary_slot = summary_draining_i ? draining_slot_q : departing_slot_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned row = 0; row < PLM_STORE_ROWS; row++) begin
      summary_nonzero_q[row] <= low_nonzero_q[summary_slot][row] ||
          (pair_code_i[summary_slot] == PLM_CODE_T4 && seventh_nonzero_q[summary_slot][row]);
    end
  end

  assign summary_nonzero_o = summary_nonzero_q;

  // FIFO, register and pipeline invariants
  // The checking logic is left out of synthesis, where the assertions expand to nothing.
`ifndef SYNTHESIS
  logic [Depth-1:0] fifo_holds_writeback_key;
  logic [Writes-1:0] port_holds_writeback_key;
  logic writeback_key_pending;
  logic [Writes-1:0] port_key_out_of_range;
  logic [Writes-1:0] port_gap;
  logic [Writes-1:0] port_holds_issue_key;
  logic [PLM_ROUTE_K-1:0] spare_port_valid;
  count_t [PLM_PAIR_SLOTS-1:0] count_check;
  int unsigned room_low_cycles;
  int unsigned writeback_wait;
  int unsigned arrival_wait;

  // Look for another update of a plain write-back's entry
  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      fifo_holds_writeback_key[entry] = fifo_valid_q[entry] && fifo_q[entry].key == writeback_q.key;
    end
    for (int unsigned port = 0; port < Writes; port++) begin
      port_holds_writeback_key[port] = upd_i[port].valid && upd_i[port].key == writeback_q.key;
      port_key_out_of_range[port] = upd_i[port].valid && 32'(upd_i[port].key.row) >= PLM_STORE_ROWS;
      port_gap[port] = port > 0 && upd_i[port].valid && !upd_i[port-1].valid;
      port_holds_issue_key[port] = issue_i && upd_i[port].valid && upd_i[port].key == issue_key_i;
    end
    for (int unsigned port = 0; port < PLM_ROUTE_K; port++) begin
      spare_port_valid[port] = port >= Writes && upd_i[port].valid;
    end
    writeback_key_pending = fifo_holds_writeback_key != '0 || port_holds_writeback_key != '0 ||
        (arrive_valid_q && arrive_q.key == writeback_q.key) ||
        (arrive_i.valid && arrive_i.key == writeback_q.key) ||
        (read_valid_q && read_q.key == writeback_q.key) ||
        (write_valid_q && write_q.key == writeback_q.key);
  end

  // Queue the same updates in a plain FIFO, one place per update in port order
  entry_t plain_q[Depth];
  fill_t valid_count;
  logic [Depth-1:0] entry_differs;

  always_ff @(posedge clk_i) begin
    pointer_t place;
    place = write_ptr_q;
    for (int unsigned port = 0; port < Writes; port++) begin
      if (upd_i[port].valid) begin
        plain_q[place] <= {upd_i[port].key, upd_i[port].value};
        place = place + 1'b1;
      end
    end
  end

  // Compare every held entry with the plain FIFO, and count the held entries
  always_comb begin
    pointer_t place;
    valid_count = '0;
    for (int unsigned offset = 0; offset < Depth; offset++) begin
      place = read_ptr_q + pointer_t'(offset);
      entry_differs[offset] = fifo_valid_q[place] != (32'(offset) < 32'(fill_q)) ||
          (fifo_valid_q[place] && fifo_q[place] != plain_q[place]);
      valid_count = valid_count + fill_t'(fifo_valid_q[offset]);
    end
  end

  // Recount the slots from the FIFO, the registers and the stages
  always_comb begin
    count_check = '0;
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      if (fifo_valid_q[entry]) count_check[fifo_q[entry].key.slot] += 1'b1;
    end
    if (arrive_valid_q) count_check[arrive_q.key.slot] += 1'b1;
    if (writeback_valid_q) count_check[writeback_q.key.slot] += 1'b1;
    if (read_valid_q) count_check[read_q.key.slot] += 1'b1;
    if (write_valid_q) count_check[write_q.key.slot] += 1'b1;
  end

  // Count the cycles since the room flag was last high and the waits of the registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_low_cycles <= 0;
      writeback_wait <= 0;
      arrival_wait <= 0;
    end else begin
      room_low_cycles <= room_q ? 0 : room_low_cycles + 1;
      writeback_wait <= writeback_valid_q && !serve_writeback ? writeback_wait + 1 : 0;
      arrival_wait <= arrive_valid_q && !serve_arrival ? arrival_wait + 1 : 0;
    end
  end

  `PLM_PROVE(FifoNoOverflow, clk_i, rst_ni, 32'(fill_q) + 32'(write_count) <= Depth)
  `PLM_ASSERT(FifoWriteWithinMark, clk_i, rst_ni,
              write_count != '0 |-> room_q || room_low_cycles < INFLIGHT - 1)
  `PLM_PROVE(FifoFillMatchesValid, clk_i, rst_ni, fill_q == valid_count)
  `PLM_PROVE(FifoHeadValidWhenFilled, clk_i, rst_ni, fill_q == '0 || head_valid)
  `PLM_ASSERT(UpdateKeyInRange, clk_i, rst_ni, port_key_out_of_range == '0)
  `PLM_ASSERT(UpdatePortsPacked, clk_i, rst_ni, port_gap == '0)
  `PLM_ASSERT(SparePortsUnused, clk_i, rst_ni, spare_port_valid == '0)
  `PLM_ASSERT(IssueNoRouterWrite, clk_i, rst_ni, port_holds_issue_key == '0)
  `PLM_ASSERT(ArrivalNeverLost, clk_i, rst_ni,
              !(arrive_i.valid && arrive_valid_q && !serve_arrival))
  `PLM_ASSERT(ArrivalKeyInRange, clk_i, rst_ni,
              arrive_i.valid |-> 32'(arrive_i.key.row) < PLM_STORE_ROWS)
  `PLM_ASSERT(ArrivalServedInTime, clk_i, rst_ni, arrival_wait < 8)
  `PLM_ASSERT(WritebackNeverLost, clk_i, rst_ni,
              !(writeback_i.valid && writeback_valid_q && !serve_writeback))
  `PLM_ASSERT(WritebackServedInTime, clk_i, rst_ni, writeback_wait < 3)
  `PLM_ASSERT(WritebackKeyInRange, clk_i, rst_ni,
              writeback_i.valid |-> 32'(writeback_i.key.row) < PLM_STORE_ROWS)
  `PLM_PROVE(PlainWritebackAlone, clk_i, rst_ni,
             !(writeback_valid_q && writeback_plain_q) || !writeback_key_pending)
  `PLM_ASSERT(
      IssueNotWrittenBack, clk_i, rst_ni,
      issue_i |-> !(writeback_valid_q && writeback_q.key == issue_key_i) && !(writeback_i.valid && writeback_i.key == issue_key_i) && !(read_valid_q && read_plain_q && read_q.key == issue_key_i))
  `PLM_ASSERT(IssueKeyInRange, clk_i, rst_ni, issue_i |-> 32'(issue_key_i.row) < PLM_STORE_ROWS)
  `PLM_ASSERT(ClearedSlotIdle, clk_i, rst_ni,
              clear_i |-> count_q[clear_slot_i] == '0 && count_d[clear_slot_i] == '0)
  `PLM_PROVE(CountMatchesContents, clk_i, rst_ni, count_q == count_check)
  `PLM_PROVE(FifoInOrder, clk_i, rst_ni, entry_differs == '0)
  `PLM_PROVE(PointersMatchFill, clk_i, rst_ni,
             pointer_t'(write_ptr_q - read_ptr_q) == pointer_t'(fill_q))
  `PLM_PROVE(RoomMatchesFill, clk_i, rst_ni, room_q == (32'(fill_q) + ROOM_MARK <= Depth))
  `PLM_ASSERT_INIT(FifoDepthPowerOfTwo, Depth == (1 << PointerW))
  `PLM_ASSERT_INIT(FifoColumnsEven, Depth % Columns == 0)
  `PLM_ASSERT_INIT(MarkBelowDepth, ROOM_MARK < Depth)
  `PLM_ASSERT_INIT(StorePortsFit, Writes <= PLM_ROUTE_K)
  `PLM_ASSERT_INIT(RowsFitMacro, PLM_STORE_ROWS <= (1 << PLM_STORE_ROW_W))
`endif

endmodule
