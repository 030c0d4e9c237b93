// Transmit FIFO proof harness

`include "plm_assert.svh"

module plm_tx_fifo_props #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 2
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             push_valid_i,
    input logic [WIDTH-1:0] push_data_i,
    input logic             pop_i,
    input logic             track_i
);

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  logic             push_ready;
  logic             not_empty;
  logic [WIDTH-1:0] pop_data;

  plm_tx_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid_i),
      .push_data_i (push_data_i),
      .push_ready_o(push_ready),
      .not_empty_o (not_empty),
      .pop_i       (pop_i),
      .pop_data_o  (pop_data)
  );

  // Start in reset
  logic first_q = 1'b1;

  always @(posedge clk_i) first_q <= 1'b0;

  always @(*) begin
    if (first_q) FirstCycleInReset : assume (!rst_ni);
  end

  // Pop like the framer, only a word that is there
  `PLM_ASSUME(PopWhenNotEmpty, clk_i, rst_ni, !pop_i || not_empty)

  // Count the words held
  logic                  push;
  logic [CountWidth-1:0] held_q;
  logic                  settled_q;

  assign push = push_valid_i && push_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q    <= '0;
      settled_q <= 1'b0;
    end else begin
      held_q    <= held_q + CountWidth'(push) - CountWidth'(pop_i);
      settled_q <= 1'b1;
    end
  end

  `PLM_PROVE(HeldInRange, clk_i, rst_ni, held_q <= CountWidth'(DEPTH))
  `PLM_PROVE(NotEmptyWhenHeld, clk_i, rst_ni, not_empty == (held_q != '0))
  `PLM_PROVE(ReadyExactlyUnlessFull, clk_i, rst_ni,
             !settled_q || (push_ready == (held_q != CountWidth'(DEPTH))))
  `PLM_PROVE(NotReadyAfterReset, clk_i, rst_ni, settled_q || !push_ready)

  // Follow one accepted word, picked freely, to its pop
  logic                  tracking_q;
  logic [     WIDTH-1:0] tracked_q;
  logic [CountWidth-1:0] ahead_q;
  logic                  check_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      tracked_q  <= '0;
      ahead_q    <= '0;
      check_q    <= 1'b0;
    end else begin
      check_q <= 1'b0;
      if (!tracking_q) begin
        if (push && track_i) begin
          tracking_q <= 1'b1;
          tracked_q  <= push_data_i;
          ahead_q    <= held_q - CountWidth'(pop_i);
        end
      end else if (pop_i) begin
        if (ahead_q == '0) begin
          tracking_q <= 1'b0;
          check_q    <= 1'b1;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  `PLM_PROVE(TrackedWordHeld, clk_i, rst_ni, !tracking_q || ahead_q < held_q)
  `PLM_PROVE(TrackedWordInOrder, clk_i, rst_ni, !check_q || pop_data == tracked_q)

  // Reach a full FIFO and a checked word that waited behind a full FIFO
  logic deep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) deep_q <= 1'b0;
    else if (tracking_q && ahead_q == CountWidth'(DEPTH - 1)) deep_q <= 1'b1;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      ReachFull : cover (held_q == CountWidth'(DEPTH) && pop_i);
      ReachDeepCheck : cover (check_q && deep_q);
    end
  end

endmodule
