// Correction router testbench

module plm_corr_router_tb;

  import plm_pkg::*;
  import plm_rx_decode_pkg::*;

  localparam int unsigned MaxGroups = 40000;
  localparam int unsigned CycleLimit = 4000000;
  localparam int unsigned K = PLM_ROUTE_K;
  localparam int unsigned StoreBanks = PLM_STORE_BANKS;
  localparam int unsigned FlipBanks = PLM_FLIP_BANKS;
  localparam int unsigned Banks = StoreBanks + FlipBanks;
  localparam int unsigned DrainCycles = 64;

  logic clk;
  logic rst_n;

  // Design under test
  logic dec_valid;
  plm_dec_group_t dec_group;
  logic [PLM_ROUTER_FIFO_W-1:0] credit_return;
  logic [PLM_ROUTER_FIFO_W-1:0] retire;
  logic [PLM_ROUTER_FIFO_W-1:0] dropped;
  logic [PLM_ROUTER_FIFO_W-1:0] backlog;
  plm_writeback_t writeback;
  plm_bank_op_t upd[StoreBanks][K];
  logic [StoreBanks-1:0] upd_room;
  plm_flip_entry_t flip[FlipBanks][K];
  logic [FlipBanks-1:0] flip_room;
  logic hold;
  logic extra;

  // Hold the boundary high and report every FIFO calm, so that every group is admitted
  // The cut is tested in the decode loop bench, which has passes and boundaries.
  plm_corr_router u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .boundary_i     (1'b1),
      .forming_pair_i ('0),
      .dec_valid_i    (dec_valid),
      .dec_group_i    (dec_group),
      .credit_return_o(credit_return),
      .retire_o       (retire),
      .backlog_o      (backlog),
      .writeback_o    (writeback),
      .upd_o          (upd),
      .upd_room_i     (upd_room),
      .upd_level_i    ('1),
      .flip_o         (flip),
      .flip_room_i    (flip_room),
      .flip_level_i   ('1),
      .cut_o          (),
      .drop_o         (dropped),
      .hold_o         (hold),
      .extra_o        (extra)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Stimulus
  plm_dec_group_t groups[MaxGroups];
  int unsigned gaps[MaxGroups];
  int unsigned total;

  // Bank FIFO models, store banks first
  int unsigned fill[Banks];
  int unsigned since_room[Banks];
  int unsigned frozen[Banks];
  logic [Banks-1:0] room_next;
  int unsigned drain_percent;
  int unsigned freeze_permille;
  int unsigned late_flag;
  int unsigned fifo_depth[Banks];
  int unsigned room_mark[Banks];

  // Run state
  int trace;
  int unsigned cycle;
  int unsigned sent;
  int unsigned retired;
  int unsigned credits;
  int unsigned returned;
  int unsigned errors;
  int unsigned hold_cycles;
  int unsigned extra_cycles;
  int unsigned max_backlog;
  int unsigned max_fill[Banks];

  task automatic fail(string message);
    errors++;
    $fdisplay(trace, "E %0d %s", cycle, message);
    if (errors <= 20) $display("cycle %0d: %s", cycle, message);
  endtask

  // Load the decoded groups
  task automatic load_stimulus(string path);
    int handle;
    int unsigned gap;
    int unsigned slot;
    int unsigned group;
    int unsigned code;
    int unsigned older;
    int unsigned newer;
    int unsigned merged;
    int unsigned status;
    int unsigned count;
    int unsigned valid;
    int unsigned position[PLM_T_MAX];
    logic [39:0] issue;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $display("cannot open %s, run dv/unit/corr_router/gen_groups.py first", path);
      $display("TEST FAILED");
      $fatal(1);
    end
    if ($fscanf(handle, "groups %d\n", total) != 1 || total == 0 || total > MaxGroups) begin
      $display("bad header in %s", path);
      $display("TEST FAILED");
      $fatal(1);
    end
    for (int unsigned index = 0; index < total; index++) begin
      if ($fscanf(
              handle, " G %d %d %d %d %d %d %h", gap, slot, group, code, older, newer, merged
          ) != 7) begin
        $display("cannot parse group %0d of %s", index, path);
        $display("TEST FAILED");
        $fatal(1);
      end
      gaps[index] = gap;
      groups[index] = '0;
      groups[index].info.slot = plm_pair_slot_t'(slot);
      groups[index].info.group = plm_group_t'(group);
      groups[index].info.code = plm_code_e'(code);
      groups[index].info.older_block = plm_block_slot_t'(older);
      groups[index].info.newer_block = plm_block_slot_t'(newer);
      groups[index].merged = PLM_NDEC'(merged);
      for (int unsigned lane = 0; lane < PLM_NDEC; lane++) begin
        if ($fscanf(
                handle,
                " %d %d %d %d %d %d %d %h",
                status,
                count,
                valid,
                position[0],
                position[1],
                position[2],
                position[3],
                issue
            ) != 8) begin
          $display("cannot parse lane %0d of group %0d of %s", lane, index, path);
          $display("TEST FAILED");
          $fatal(1);
        end
        groups[index].issue[lane] = issue;
        groups[index].result[lane].status = plm_dec_status_e'(status);
        groups[index].result[lane].count = 3'(count);
        groups[index].result[lane].pos_valid = PLM_T_MAX'(valid);
        for (int unsigned index_in_lane = 0; index_in_lane < PLM_T_MAX; index_in_lane++) begin
          groups[index].result[lane].pos[index_in_lane] = PLM_POS_W'(position[index_in_lane]);
        end
      end
    end
    $fclose(handle);
    $display("loaded %0d groups from %s", total, path);
  endtask

  // Log the writes of this cycle and step the bank FIFO models
  task automatic observe();
    int unsigned writes;
    int unsigned start_fill;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      writes = 0;
      if (bank < StoreBanks) begin
        for (int unsigned port = 0; port < K; port++) begin
          if (upd[bank][port].valid) begin
            writes++;
            $fdisplay(trace, "U %0d %0d %0d %0d %0d %h", cycle, bank, port,
                      upd[bank][port].key.slot, upd[bank][port].key.row, upd[bank][port].value);
          end
        end
      end else begin
        for (int unsigned port = 0; port < K; port++) begin
          if (flip[bank-StoreBanks][port].valid) begin
            writes++;
            $fdisplay(trace, "F %0d %0d %0d %0d %0d %0d %h", cycle, bank - StoreBanks, port,
                      flip[bank-StoreBanks][port].block, flip[bank-StoreBanks][port].halfrow,
                      flip[bank-StoreBanks][port].byte_index, flip[bank-StoreBanks][port].mask);
          end
        end
      end

      // Check the writes against the room flag and the FIFO depth
      since_room[bank] = (bank < StoreBanks ? upd_room[bank] : flip_room[bank-StoreBanks]) ?
          writes : since_room[bank] + writes;
      if (since_room[bank] > room_mark[bank]) begin
        fail($sformatf(
             "bank %0d took %0d writes since its room flag was high, mark %0d",
             bank,
             since_room[bank],
             room_mark[bank]
             ));
      end
      if (fill[bank] + writes > fifo_depth[bank]) begin
        fail($sformatf("bank %0d FIFO overflows, %0d held and %0d written", bank, fill[bank], writes
             ));
      end

      // Drain at random and form the flag of the next cycle
      start_fill = fill[bank];
      fill[bank] = fill[bank] + writes;
      if (fill[bank] > max_fill[bank]) max_fill[bank] = fill[bank];
      if (frozen[bank] > 0) begin
        frozen[bank]--;
      end else if ($urandom_range(999) < freeze_permille) begin
        frozen[bank] = $urandom_range(60, 8);
      end else if (fill[bank] > 0 && $urandom_range(99) < drain_percent) begin
        fill[bank]--;
      end
      room_next[bank] = fifo_depth[bank] -
          (late_flag != 0 && bank >= StoreBanks ? start_fill : fill[bank]) >= room_mark[bank];
    end

    if (writeback.valid) begin
      $fdisplay(trace, "W %0d %0d %0d %h %h %h", cycle, writeback.slot, writeback.group,
                writeback.lane_valid, writeback.plain & writeback.lane_valid, writeback.value);
    end
    if (dropped != '0) fail($sformatf("%0d groups dropped at cycle %0d", dropped, cycle));
    if (extra) begin
      extra_cycles++;
      $fdisplay(trace, "X %0d", cycle);
    end
    if (hold) hold_cycles++;
    if (retire) begin
      retired++;
      $fdisplay(trace, "R %0d", cycle);
    end
    if (backlog > max_backlog) max_backlog = backlog;
  endtask

  // Flags are registered in the banks, so they change after the clock edge
  always @(posedge clk) begin
    if (rst_n) begin
      upd_room  <= room_next[StoreBanks-1:0];
      flip_room <= room_next[Banks-1:StoreBanks];
    end
  end

  // Send the groups against credits while the banks drain at random
  initial begin
    string path;
    int unsigned seed;
    int unsigned wait_gap;
    if (!$value$plusargs("stimulus=%s", path)) path = "stimulus.txt";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("drain=%d", drain_percent)) drain_percent = 60;
    if (!$value$plusargs("freeze=%d", freeze_permille)) freeze_permille = 4;
    if (!$value$plusargs("late_flag=%d", late_flag)) late_flag = 0;
    void'($urandom(seed));
    trace = $fopen("trace.txt", "w");
    $fdisplay(trace, "stimulus %s", path);
    $fdisplay(trace, "K %0d %0d", u_dut.StoreK, u_dut.FlipK);
    $fdisplay(trace, "mark %0d %0d", PLM_STORE_ROOM_MARK, PLM_ROOM_MARK);
    load_stimulus(path);
    $display("drain %0d %%, freeze %0d per mille, late flag %0d", drain_percent, freeze_permille,
             late_flag);

    for (int unsigned bank = 0; bank < Banks; bank++) begin
      fill[bank] = 0;
      since_room[bank] = 0;
      frozen[bank] = 0;
      max_fill[bank] = 0;
      fifo_depth[bank] = bank < StoreBanks ? PLM_UPD_FIFO_DEPTH : PLM_FLIP_FIFO_DEPTH;
      room_mark[bank] = bank < StoreBanks ? PLM_STORE_ROOM_MARK : PLM_ROOM_MARK;
    end
    room_next = '1;
    upd_room = '1;
    flip_room = '1;
    rst_n = 1'b0;
    dec_valid = 1'b0;
    dec_group = '0;
    cycle = 0;
    sent = 0;
    retired = 0;
    credits = PLM_ROUTER_FIFO_DEPTH;
    returned = 0;
    errors = 0;
    hold_cycles = 0;
    extra_cycles = 0;
    max_backlog = 0;
    wait_gap = gaps[0];
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    while (retired < total || cycle < DrainCycles) begin
      @(negedge clk);
      cycle++;
      if (cycle > CycleLimit) begin
        fail($sformatf("time-out with %0d of %0d groups retired", retired, total));
        break;
      end
      observe();

      // Present the next group once its gap has passed and a credit is held
      // A credit returned in this cycle is counted after the decision, as the scheduler would.
      dec_valid = 1'b0;
      if (sent < total) begin
        if (wait_gap > 0) begin
          wait_gap--;
        end else if (credits > 0) begin
          dec_valid = 1'b1;
          dec_group = groups[sent];
          $fdisplay(trace, "I %0d %0d", sent, cycle);
          credits--;
          sent++;
          if (sent < total) wait_gap = gaps[sent];
        end
      end
      if (credit_return) begin
        credits++;
        returned++;
      end
      if (sent % 1000 == 0 && dec_valid) $display("cycle %0d: sent %0d groups", cycle, sent);
    end

    // Let the outputs settle and check the end state
    dec_valid = 1'b0;
    repeat (DrainCycles) begin
      @(negedge clk);
      cycle++;
      observe();
      if (credit_return) begin
        credits++;
        returned++;
      end
    end
    if (backlog != 0) fail($sformatf("backlog %0d after the last retire", backlog));
    if (retired != total) fail($sformatf("%0d retires for %0d groups", retired, total));
    if (credits != PLM_ROUTER_FIFO_DEPTH || returned != total) begin
      fail($sformatf("%0d credits returned for %0d groups", returned, total));
    end

    $fdisplay(trace, "S cycles %0d", cycle);
    $fdisplay(trace, "S hold %0d", hold_cycles);
    $fdisplay(trace, "S extra %0d", extra_cycles);
    $fdisplay(trace, "S max_backlog %0d", max_backlog);
    $fdisplay(trace, "S max_fill %0d", max_fill.max() [0]);
    $fdisplay(trace, "END");
    $fclose(trace);
    $display(
        "%0d groups in %0d cycles, %0d held, %0d extra, backlog up to %0d, FIFO fill up to %0d",
        total, cycle, hold_cycles, extra_cycles, max_backlog, max_fill.max() [0]);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
