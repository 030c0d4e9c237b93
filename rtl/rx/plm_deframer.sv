// Receive deframer

`include "plm_assert.svh"

module plm_deframer
  import plm_pkg::*;
  import plm_wm_pkg::*;
  import plm_rx_core_pkg::*;
  import plm_rx_framer_pkg::PLM_RX_TAIL_STEPS;
(
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  logic                                                        step_i,
    input  logic                                                        pace_i,
    input  logic          [   PLM_WORD_IDX_W-1:0]                       index_i,
    input  logic          [    PLM_RX_SLOT_W-1:0]                       head_i,
    input  plm_rx_block_t [  PLM_BLOCK_SLOTS-1:0]                       blocks_i,
    input  logic                                                        summary_valid_i,
    input  logic                                                        draining_nonzero_i,
    input  logic                                                        departing_nonzero_i,
    input  logic          [  PLM_BLOCK_SLOTS-1:0]                       settled_i,
    output logic          [PLM_RX_READ_LANES-1:0]                       read_valid_o,
    output logic          [PLM_RX_READ_LANES-1:0][   PLM_WM_SLOT_W-1:0] read_slot_o,
    output logic          [PLM_RX_READ_LANES-1:0][PLM_WM_HALFROW_W-1:0] read_halfrow_o,
    input  logic          [PLM_RX_READ_LANES-1:0]                       read_valid_i,
    input  logic          [PLM_RX_READ_LANES-1:0][PLM_WM_HALF_BITS-1:0] read_data_i,
    output logic                                                        client_tvalid_o,
    output logic          [            PLM_W-1:0]                       client_tdata_o,
    output logic                                                        client_tuser_o,
    output logic                                                        client_tlast_o,
    output logic                                                        bad_block_o
);

  localparam int unsigned Lanes = PLM_RX_READ_LANES;
  localparam int unsigned Lag = PLM_RX_DELIVERY_LAG;
  localparam int unsigned LastWord = PLM_WORDS - 1;
  localparam int unsigned ReadDelay = PLM_RX_ROW_LATENCY;
  localparam int unsigned ReturnDelay = ReadDelay + PLM_WM_READ_LATENCY;
  localparam int unsigned FinishDelay = ReturnDelay + 3;
  localparam int unsigned MaxDrift = 3;
  localparam int unsigned ColumnW = PLM_ROW_W + 1;
  localparam int unsigned WordStep = PLM_W - PLM_N;
  localparam int unsigned LastColumn = PLM_N - 1;
  localparam int unsigned FirstWordEnd = PLM_OH_BITS + PLM_W - 1;
  localparam int unsigned LeadW = PLM_WORD_IDX_W + 2;
  localparam int unsigned SyncLead = Lag + 1;

  typedef logic [PLM_WORD_IDX_W-1:0] word_t;
  typedef logic [PLM_ROW_W-1:0] row_t;
  typedef logic [ColumnW-1:0] column_t;
  typedef logic [PLM_SLOT_CNT_W-1:0] count_t;
  typedef logic [PLM_RX_SLOT_W-1:0] slot_t;
  typedef logic [$clog2(PLM_W)-1:0] offset_t;
  typedef logic [$clog2(PLM_W)+1:0] distance_t;
  typedef logic signed [LeadW-1:0] lead_t;

  // Place of a bit as row and column of the block
  typedef struct packed {
    row_t row;
    row_t column;
  } place_t;

  // Delivery facts of one block, one entry per period parity
  typedef struct packed {
    logic                      valid;
    logic                      marked;
    plm_code_e                 code;
    slot_t                     slot;
    logic [PLM_RX_STAMP_W-1:0] stamp;
    offset_t                   bit_offset;
    logic                      summary_seen;
    logic                      nonzero;
    logic                      count_trusted;
    count_t                    count;
    logic                      code_differs;
    logic                      done;
    logic                      bad;
    count_t                    words;
  } verdict_t;

  typedef enum logic [1:0] {
    CHECK_NONE  = 2'd0,
    CHECK_COUNT = 2'd1,
    CHECK_OWN   = 2'd2
  } check_e;

  // Tag of a read request, returned with its data
  typedef struct packed {
    logic [1:0] push;
    check_e     check;
    logic       entry;
  } read_tag_t;

  // Emission handed to the packer and on to the output stage
  typedef struct packed {
    logic   late;
    logic   entry;
    count_t word;
  } meta_t;

  typedef struct packed {
    logic       valid;
    logic [1:0] depth;
    row_t       offset;
    plm_code_e  code;
    logic       zero;
    meta_t      meta;
  } emit_t;

  function automatic row_t info_bits(plm_code_e code);
    return (code == PLM_CODE_T4) ? row_t'(PLM_INFO_T4) : row_t'(PLM_INFO_T3);
  endfunction

  function automatic count_t slot_count(plm_code_e code);
    return (code == PLM_CODE_T4) ? count_t'(PLM_SLOTS_T4) : count_t'(PLM_SLOTS_T3);
  endfunction

  // Move an information place on by one client word
  function automatic place_t next_info_place(place_t place, plm_code_e code);
    column_t column;
    place_t  next;
    column = column_t'(place.column) + column_t'(PLM_W) - column_t'(info_bits(code));
    if (column >= column_t'(info_bits(code))) begin
      next.column = row_t'(column - column_t'(info_bits(code)));
      next.row = place.row + row_t'(2);
    end else begin
      next.column = row_t'(column);
      next.row = place.row + row_t'(1);
    end
    return next;
  endfunction

  // Information place of a payload bit of client word 0, evaluated at elaboration
  function automatic place_t info_place(int unsigned position, int unsigned row_bits);
    place_t place;
    place.row = row_t'(position / row_bits);
    place.column = row_t'(position % row_bits);
    return place;
  endfunction

  localparam place_t FirstStartT3 = info_place(PLM_OH_BITS, PLM_INFO_T3);
  localparam place_t FirstStartT4 = info_place(PLM_OH_BITS, PLM_INFO_T4);
  localparam place_t FirstEndT3 = info_place(FirstWordEnd, PLM_INFO_T3);
  localparam place_t FirstEndT4 = info_place(FirstWordEnd, PLM_INFO_T4);

  // Move the last bit of the replayed word on by one or two words
  function automatic place_t next_stream_place(place_t place, logic twice);
    column_t column;
    place_t  next;
    column = column_t'(place.column) + (twice ? column_t'(2 * WordStep) : column_t'(WordStep));
    next.row = place.row + (twice ? row_t'(2) : row_t'(1));
    next.column = row_t'(column);
    if (column > column_t'(LastColumn)) begin
      next.column = row_t'(column - column_t'(PLM_N));
      next.row = next.row + row_t'(1);
    end
    return next;
  endfunction

  localparam place_t FirstStreamPlace = '{
      row: row_t'((PLM_W - 1) / PLM_N),
      column: row_t'((PLM_W - 1) % PLM_N)
  };

  // Follow the period of the arriving block
  logic block_start;
  logic period_q;
  logic period;

  assign block_start = step_i && (index_i == '0);
  assign period = block_start ? !period_q : period_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) period_q <= 1'b0;
    else if (block_start) period_q <= !period_q;
  end

  // Collect the delivery facts of B(m-7)
  verdict_t [1:0] verdict_q;
  logic count_step;
  logic own_step;
  slot_t deliver_slot;
  slot_t count_slot;
  logic overhead_valid;
  logic overhead_trusted;
  count_t overhead_count;
  logic overhead_differs;
  read_tag_t return_tag;
  // The own-code result is written into the verdict in the cycle before finish
  // reads it, so the overhead check has no room for a third stage.
  localparam int unsigned CheckDelay = 2;
  read_tag_t [CheckDelay-1:0] check_tag_q;
  read_tag_t check_tag;
  logic [FinishDelay-1:0] finish_q;
  logic [FinishDelay-1:0] finish_entry_q;
  logic finish;
  logic finish_entry;
  logic [PLM_RX_STAMP_W-1:0] stamp_age;

  assign count_step = step_i && (index_i == word_t'(PLM_RX_COUNT_WORD));
  assign own_step = step_i && (index_i == word_t'(PLM_RX_OWN_CODE_WORD));
  assign deliver_slot = head_i - slot_t'(PLM_RX_DELIVERY_AGE);
  assign count_slot = deliver_slot + 1'b1;
  assign finish = finish_q[FinishDelay-1];
  assign finish_entry = finish_entry_q[FinishDelay-1];
  assign stamp_age = blocks_i[head_i].stamp - blocks_i[deliver_slot].stamp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_q <= '0;
      finish_entry_q <= '0;
    end else begin
      finish_q <= {finish_q[FinishDelay-2:0], own_step};
      finish_entry_q <= {finish_entry_q[FinishDelay-2:0], period};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_q <= '0;
    end else begin
      // Assume nonzero pairs until the summary comes
      // A summary that misses the verdict then flags the block bad instead of leaving the flag
      // of the block two periods back.
      if (block_start) begin
        verdict_q[period].summary_seen <= 1'b0;
        verdict_q[period].nonzero <= 1'b1;
        verdict_q[period].done <= 1'b0;
      end

      // Take both pairs as they stood after the last pass
      if (summary_valid_i) begin
        verdict_q[period].summary_seen <= 1'b1;
        verdict_q[period].nonzero <= draining_nonzero_i || departing_nonzero_i;
      end

      if (count_step) begin
        verdict_q[period].valid <= blocks_i[deliver_slot].valid;
        verdict_q[period].marked <= blocks_i[deliver_slot].marked;
        verdict_q[period].code <= blocks_i[deliver_slot].code;
        verdict_q[period].slot <= deliver_slot;
        verdict_q[period].stamp <= blocks_i[deliver_slot].stamp;
        verdict_q[period].bit_offset <= blocks_i[deliver_slot].bit_offset;
        verdict_q[period].count_trusted <= 1'b0;
        verdict_q[period].code_differs <= 1'b0;
      end

      if (overhead_valid && check_tag.check == CHECK_COUNT) begin
        verdict_q[check_tag.entry].count_trusted <= overhead_trusted;
        verdict_q[check_tag.entry].count <= overhead_count;
      end
      if (overhead_valid && check_tag.check == CHECK_OWN) begin
        verdict_q[check_tag.entry].code_differs <= overhead_differs;
      end

      // Fix the flag and the word count
      if (finish) begin
        verdict_q[finish_entry].done <= 1'b1;
        if (verdict_q[finish_entry].marked) begin
          verdict_q[finish_entry].bad   <= 1'b1;
          verdict_q[finish_entry].words <= slot_count(verdict_q[finish_entry].code);
        end else begin
          verdict_q[finish_entry].bad <= !verdict_q[finish_entry].count_trusted ||
              verdict_q[finish_entry].nonzero ||
              verdict_q[finish_entry].code_differs;
          verdict_q[finish_entry].words <= verdict_q[finish_entry].count_trusted ?
              verdict_q[finish_entry].count : slot_count(
              verdict_q[finish_entry].code
          );
        end
      end
    end
  end

  // Replay the delivered block a fixed lag behind arrival
  // A line word without an aligned word (pace_i) steps the replay too. A
  // finished replay waits for aligned word 4 of the arriving block, which
  // absorbs a replay that ran ahead across a late slip or a loss of lock.
  logic synced_q;
  word_t replay_q;
  logic context_valid_q;
  logic context_read_q;
  plm_code_e context_code_q;
  slot_t context_slot_q;
  logic context_entry_q;
  offset_t context_offset_q;
  place_t stream_q;
  logic advance;
  logic replay_end;
  logic switch_context;
  logic replay_step;
  lead_t lead;
  logic behind;
  logic twice;
  place_t stream_next;
  row_t first_read;
  logic [1:0] read_rows;
  verdict_t incoming;

  assign incoming = verdict_q[period];
  assign advance = step_i || pace_i;
  assign replay_end = replay_q == word_t'(LastWord);
  assign switch_context = step_i && (index_i >= word_t'(Lag)) &&
      (synced_q ? replay_end : (index_i == word_t'(Lag)));
  assign replay_step = switch_context || (advance && synced_q && !replay_end);

  // Measure how far the replay trails arrival, in sync the lead is Lag + 1
  assign lead = lead_t'(index_i) - lead_t'(replay_q);

  always_comb begin
    behind = 1'b0;
    for (int drift = 1; drift <= int'(MaxDrift); drift++) begin
      if (lead == lead_t'(SyncLead + drift) || lead == lead_t'(SyncLead + drift - PLM_WORDS)) begin
        behind = 1'b1;
      end
    end
  end

  always_comb begin
    twice = 1'b0;
    if (switch_context) begin
      stream_next = FirstStreamPlace;
      first_read  = '0;
    end else begin
      twice = step_i && !context_read_q && behind && (replay_q + word_t'(2) < word_t'(LastWord));
      stream_next = next_stream_place(stream_q, twice);
      first_read = stream_q.row + 1'b1;
    end
    read_rows = 2'(stream_next.row - first_read + 1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      synced_q <= 1'b0;
      replay_q <= '0;
      context_valid_q <= 1'b0;
      context_read_q <= 1'b0;
      context_code_q <= PLM_CODE_T3;
      context_slot_q <= '0;
      context_entry_q <= 1'b0;
      context_offset_q <= '0;
      stream_q <= FirstStreamPlace;
    end else if (replay_step) begin
      synced_q <= 1'b1;
      stream_q <= stream_next;
      if (switch_context) begin
        replay_q <= '0;
        context_valid_q <= incoming.valid;
        context_read_q <= incoming.valid && !incoming.marked;
        context_code_q <= incoming.code;
        context_slot_q <= incoming.slot;
        context_entry_q <= period;
        context_offset_q <= incoming.bit_offset;
      end else begin
        replay_q <= replay_q + (twice ? word_t'(2) : word_t'(1));
      end
    end
  end

  // Request the rows that start in the replayed word, and the row-0 checks
  logic [Lanes-1:0] request_valid;
  slot_t [Lanes-1:0] request_slot;
  plm_wm_halfrow_t [Lanes-1:0] request_halfrow;
  read_tag_t request_tag;
  logic reading;
  logic count_read;
  logic own_read;
  slot_t read_slot;

  assign reading = replay_step && (switch_context ? incoming.valid && !incoming.marked : context_read_q);
  assign read_slot = switch_context ? incoming.slot : context_slot_q;
  assign count_read = count_step && blocks_i[deliver_slot].valid && !blocks_i[deliver_slot].marked &&
      blocks_i[count_slot].valid;
  assign own_read = own_step && incoming.valid && !incoming.marked;

  always_comb begin
    request_valid = '0;
    for (int lane = 0; lane < Lanes; lane++) request_slot[lane] = read_slot;
    request_halfrow = '0;
    request_tag = '0;
    request_tag.entry = period;

    if (reading) begin
      request_tag.push = read_rows;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (lane < 2 * int'(read_rows)) begin
          request_valid[lane]   = 1'b1;
          request_halfrow[lane] = plm_wm_halfrow_t'(2 * first_read + lane);
        end
      end
    end

    if (count_read) begin
      request_tag.check = CHECK_COUNT;
      request_valid[3:2] = 2'b11;
      request_slot[2] = count_slot;
      request_slot[3] = count_slot;
      request_halfrow[2] = plm_wm_halfrow_t'(0);
      request_halfrow[3] = plm_wm_halfrow_t'(1);
    end
    if (own_read) begin
      request_tag.check = CHECK_OWN;
      request_valid[3:2] = 2'b11;
      request_slot[2] = incoming.slot;
      request_slot[3] = incoming.slot;
      request_halfrow[2] = plm_wm_halfrow_t'(0);
      request_halfrow[3] = plm_wm_halfrow_t'(1);
    end
  end

  // Hold the requests until arrival writes the same word's rows
  logic [ReadDelay-1:0][Lanes-1:0] delay_valid_q;
  slot_t [ReadDelay-1:0][Lanes-1:0] delay_slot_q;
  plm_wm_halfrow_t [ReadDelay-1:0][Lanes-1:0] delay_halfrow_q;
  read_tag_t [ReturnDelay-1:0] tag_q;
  logic [ReturnDelay-1:0] tag_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_valid_q <= '0;
      delay_slot_q <= '0;
      delay_halfrow_q <= '0;
      tag_q <= '0;
      tag_valid_q <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[ReadDelay-2:0], request_valid};
      delay_slot_q <= {delay_slot_q[ReadDelay-2:0], request_slot};
      delay_halfrow_q <= {delay_halfrow_q[ReadDelay-2:0], request_halfrow};
      tag_q <= {tag_q[ReturnDelay-2:0], request_tag};
      tag_valid_q <= {tag_valid_q[ReturnDelay-2:0], request_valid != '0};
    end
  end

  assign read_valid_o = delay_valid_q[ReadDelay-1];
  assign read_slot_o = delay_slot_q[ReadDelay-1];
  assign read_halfrow_o = delay_halfrow_q[ReadDelay-1];
  assign return_tag = tag_valid_q[ReturnDelay-1] ? tag_q[ReturnDelay-1] : '0;

  // Check the overhead of a returned row 0
  logic [PLM_N-1:0] returned_row;

  assign returned_row = {read_data_i[3], read_data_i[2]};

  plm_dfr_overhead u_overhead (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (return_tag.check != CHECK_NONE),
      .overhead_i     (returned_row[PLM_OH_BITS-1:0]),
      .code_i         (verdict_q[return_tag.entry].code),
      .valid_o        (overhead_valid),
      .count_trusted_o(overhead_trusted),
      .count_o        (overhead_count),
      .code_differs_o (overhead_differs)
  );

  // The tag of the checked row trails the returned data by the checker stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) check_tag_q <= '0;
    else check_tag_q <= {check_tag_q[CheckDelay-2:0], return_tag};
  end

  assign check_tag = check_tag_q[CheckDelay-1];

  // Decide which client word ends in the replayed word
  logic word_step_q;
  count_t word_q;
  place_t word_first_q;
  place_t word_last_q;
  logic word_reached;
  logic word_due;
  logic [1:0] word_depth;
  emit_t emit;

  // Give a zero block a word on every step after its first
  // Its replay can double-step to catch up, which makes two words due at once, and a word still
  // waiting when the replay ends would be lost at the context switch. Zero words have no latency
  // to keep, so they run ahead of the replay instead.
  assign word_reached = (word_last_q.row < stream_q.row) ||
      ((word_last_q.row == stream_q.row) && (word_last_q.column <= stream_q.column));
  assign word_due = word_step_q && context_valid_q && (word_q < slot_count(
      context_code_q
  )) && (word_reached || (!context_read_q && (word_q != '0)));
  assign word_depth = 2'(stream_q.row - word_first_q.row);

  // Find words whose last bit came in the second line word of the aligned word
  // Such a word is due one line word later than the others, so it is held one
  // more cycle to keep the latency equal for every bit offset.
  distance_t last_distance;
  logic word_late;

  always_comb begin
    last_distance = distance_t'(stream_q.column) - distance_t'(word_last_q.column);
    if (stream_q.row != word_last_q.row) last_distance = last_distance + distance_t'(PLM_N);
    if (stream_q.row == word_last_q.row + row_t'(2))
      last_distance = last_distance + distance_t'(PLM_N);
  end

  assign word_late = context_read_q && (last_distance < distance_t'(context_offset_q));

  always_comb begin
    emit = '0;
    emit.valid = word_due;
    emit.depth = context_read_q ? word_depth : 2'd1;
    emit.offset = word_first_q.column;
    emit.code = context_code_q;
    emit.zero = !context_read_q;
    emit.meta.entry = context_entry_q;
    emit.meta.late = word_late;
    emit.meta.word = word_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_step_q <= 1'b0;
      word_q <= '0;
      word_first_q <= '0;
      word_last_q <= '0;
    end else begin
      word_step_q <= advance && (synced_q || switch_context);
      if (switch_context) begin
        word_q <= '0;
        word_first_q <= (incoming.code == PLM_CODE_T4) ? FirstStartT4 : FirstStartT3;
        word_last_q <= (incoming.code == PLM_CODE_T4) ? FirstEndT4 : FirstEndT3;
      end else if (word_due) begin
        word_q <= word_q + 1'b1;
        word_first_q <= next_info_place(word_first_q, context_code_q);
        word_last_q <= next_info_place(word_last_q, context_code_q);
      end
    end
  end

  // Wait for the rows of the replayed word to reach the buffer
  localparam int unsigned EmitDelay = ReturnDelay;
  emit_t [EmitDelay-1:0] emit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) emit_q <= '0;
    else emit_q <= {emit_q[EmitDelay-2:0], emit};
  end

  // Pack the client words
  logic packed_valid;
  logic [PLM_W-1:0] packed_data;
  meta_t packed_meta;
  logic [1:0] push;

  assign push = (tag_valid_q[ReturnDelay-1] && read_valid_i[0]) ? tag_q[ReturnDelay-1].push : 2'd0;

  plm_dfr_pack #(
      .META_W($bits(meta_t))
  ) u_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push),
      .first_row_i ({read_data_i[1], read_data_i[0]}),
      .second_row_i({read_data_i[3], read_data_i[2]}),
      .emit_i      (emit_q[EmitDelay-1].valid),
      .depth_i     (emit_q[EmitDelay-1].depth),
      .offset_i    (emit_q[EmitDelay-1].offset),
      .code_i      (emit_q[EmitDelay-1].code),
      .zero_i      (emit_q[EmitDelay-1].zero),
      .meta_i      (emit_q[EmitDelay-1].meta),
      .valid_o     (packed_valid),
      .data_o      (packed_data),
      .meta_o      (packed_meta)
  );

  // Apply the word count and the flag
  verdict_t outgoing;
  logic out_valid_q;
  logic [PLM_W-1:0] out_data_q;
  logic out_user_q;
  logic out_last_q;
  logic bad_block_q;
  logic out_late_q;

  assign outgoing = verdict_q[packed_meta.entry];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_user_q  <= 1'b0;
      out_last_q  <= 1'b0;
      out_late_q  <= 1'b0;
      bad_block_q <= 1'b0;
    end else begin
      out_late_q <= packed_meta.late;
      out_valid_q <= packed_valid && (packed_meta.word < outgoing.words);
      out_user_q <= packed_valid && outgoing.bad;
      out_last_q <= packed_valid && (packed_meta.word == outgoing.words - 1'b1) &&
          (outgoing.words != '0);
      bad_block_q <= packed_valid && (packed_meta.word == '0) && outgoing.bad;
    end
  end

  always_ff @(posedge clk_i) begin
    if (packed_valid) out_data_q <= packed_data;
  end

  logic unused_fields;
  assign unused_fields = ^{check_tag.push, incoming, outgoing, returned_row[PLM_N-1:PLM_OH_BITS]};

  // Hold a late word until the next line word reaches the output
  // Its last bit came in the line word after the one that stepped it, so it
  // leaves with that line word, which keeps the latency equal for every bit
  // offset and any gap pattern.
  localparam int unsigned OutDelay = EmitDelay + 5;
  logic [OutDelay-1:0] tick_q;
  logic tick;
  logic late_held_q;
  logic late_user_q;
  logic late_last_q;
  logic [PLM_W-1:0] late_data_q;
  logic early_valid;
  logic late_release;

  assign tick = tick_q[OutDelay-1];
  assign early_valid = out_valid_q && !out_late_q;
  assign late_release = late_held_q && tick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tick_q <= '0;
    else tick_q <= {tick_q[OutDelay-2:0], advance};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_held_q <= 1'b0;
      late_user_q <= 1'b0;
      late_last_q <= 1'b0;
    end else if (out_valid_q && out_late_q) begin
      late_held_q <= 1'b1;
      late_user_q <= out_user_q;
      late_last_q <= out_last_q;
    end else if (late_release) begin
      late_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_valid_q && out_late_q) late_data_q <= out_data_q;
  end

  assign client_tvalid_o = early_valid || late_release;
  assign client_tdata_o = late_release ? late_data_q : out_data_q;
  assign client_tuser_o = late_release ? late_user_q : out_user_q && early_valid;
  assign client_tlast_o = late_release ? late_last_q : out_last_q && early_valid;
  assign bad_block_o = bad_block_q;

  // Delivery rules
  // A replay runs at most one word ahead, after a late slip, or up to the drift limit behind
  logic lead_in_range;

  assign lead_in_range = (lead >= lead_t'(SyncLead - 1) && lead <= lead_t'(SyncLead + MaxDrift)) ||
      (lead >= lead_t'(SyncLead - 1 - PLM_WORDS) && lead <= lead_t'(SyncLead + MaxDrift - PLM_WORDS));

  // Cover the flag rules, each alone
  `PLM_COVER(rx_flag_marked, clk_i, rst_ni,
             finish && verdict_q[finish_entry].valid && verdict_q[finish_entry].marked)
  `PLM_COVER(rx_flag_untrusted_count, clk_i, rst_ni, finish && verdict_q[finish_entry].valid &&
             !verdict_q[finish_entry].marked && !verdict_q[finish_entry].count_trusted &&
             !verdict_q[finish_entry].nonzero && !verdict_q[finish_entry].code_differs)
  `PLM_COVER(rx_flag_nonzero_syndrome, clk_i, rst_ni, finish && verdict_q[finish_entry].valid &&
             !verdict_q[finish_entry].marked && verdict_q[finish_entry].count_trusted &&
             verdict_q[finish_entry].nonzero && !verdict_q[finish_entry].code_differs)
  `PLM_COVER(rx_flag_own_code, clk_i, rst_ni, finish && verdict_q[finish_entry].valid &&
             !verdict_q[finish_entry].marked && verdict_q[finish_entry].count_trusted &&
             !verdict_q[finish_entry].nonzero && verdict_q[finish_entry].code_differs)
  `PLM_COVER(rx_flag_clear, clk_i, rst_ni, finish && verdict_q[finish_entry].valid &&
             !verdict_q[finish_entry].marked && verdict_q[finish_entry].count_trusted &&
             !verdict_q[finish_entry].nonzero && !verdict_q[finish_entry].code_differs)

  `PLM_ASSERT(VerdictBeforeFirstWord, clk_i, rst_ni, packed_valid |-> outgoing.done)
  `PLM_ASSERT(SummaryBeforeFlag, clk_i, rst_ni,
              finish && verdict_q[finish_entry].valid |-> verdict_q[finish_entry].summary_seen)
  `PLM_ASSERT(SummaryOncePerBlock, clk_i, rst_ni,
              summary_valid_i |-> !verdict_q[period].summary_seen)
  `PLM_ASSERT(
      WholeBlockScheduled, clk_i, rst_ni,
      switch_context && synced_q && context_valid_q |-> (word_q + count_t'(word_due)) == slot_count(
      context_code_q))
  `PLM_ASSERT(
      DeliverSevenBack, clk_i, rst_ni,
      count_step && blocks_i[deliver_slot].valid |-> stamp_age == PLM_RX_STAMP_W'(PLM_RX_DELIVERY_AGE))
  `PLM_ASSERT(ReplayDriftSmall, clk_i, rst_ni, step_i && synced_q && !replay_end |-> lead_in_range)
  `PLM_ASSERT(OneOrTwoRows, clk_i, rst_ni, reading |-> read_rows inside {2'd1, 2'd2})
  `PLM_ASSERT(CheckLanesFree, clk_i, rst_ni,
              (count_read || own_read) && reading |-> read_rows == 2'd1)
  `PLM_ASSERT(ReadSettledSlot, clk_i, rst_ni, read_valid_o[0] |-> settled_i[read_slot_o[0]])
  `PLM_ASSERT(ReturnWithTag, clk_i, rst_ni, read_valid_i != '0 |-> tag_valid_q[ReturnDelay-1])
  `PLM_ASSERT(CheckResultInOrder, clk_i, rst_ni, overhead_valid |-> check_tag.check != CHECK_NONE)
  `PLM_ASSERT(CheckDoneBeforeFinish, clk_i, rst_ni, finish |-> !overhead_valid)
  `PLM_ASSERT(LateWordAlone, clk_i, rst_ni, !(late_release && early_valid))
  `PLM_ASSERT(LateWordReleased, clk_i, rst_ni,
              out_valid_q && out_late_q |-> !late_held_q || late_release)
  `PLM_ASSERT(WordWithItsTick, clk_i, rst_ni, out_valid_q |-> tick)
  `PLM_ASSERT_INIT(TailCoversDelivery, PLM_RX_TAIL_STEPS >= Lag + MaxDrift + 1)
  `PLM_ASSERT(LastBitWithinWord, clk_i, rst_ni,
              word_due && context_read_q |-> last_distance < distance_t'(PLM_W))
  `PLM_ASSERT(DepthInRange, clk_i, rst_ni,
              word_due && context_read_q |-> word_depth inside {2'd1, 2'd2, 2'd3})

endmodule
