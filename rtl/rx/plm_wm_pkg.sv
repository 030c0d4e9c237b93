// Window memory definitions

package plm_wm_pkg;

  import plm_pkg::*;

  // Block slots and half-rows
  localparam int unsigned PLM_WM_SLOT_W = $clog2(PLM_BLOCK_SLOTS);
  localparam int unsigned PLM_WM_HALF_BITS = PLM_N / 2;
  localparam int unsigned PLM_WM_HALFROWS = 2 * PLM_N;
  localparam int unsigned PLM_WM_HALFROW_W = $clog2(PLM_WM_HALFROWS);

  // Banks. Odd slots are rotated by half the banks, so a delivery read a few
  // words behind arrival in a slot of the other parity lands in other banks.
  localparam int unsigned PLM_WM_BANKS = 32;
  localparam int unsigned PLM_WM_BANK_W = $clog2(PLM_WM_BANKS);
  localparam int unsigned PLM_WM_RAM_DEPTH = 256;
  localparam int unsigned PLM_WM_RAM_WIDTH = 256;
  localparam int unsigned PLM_WM_ADDR_W = $clog2(PLM_WM_RAM_DEPTH);
  localparam int unsigned PLM_WM_SLOT_WORDS = PLM_WM_HALFROWS / PLM_WM_BANKS;

  // Flip bytes of a half-row
  localparam int unsigned PLM_WM_MASK_W = 8;
  localparam int unsigned PLM_WM_BYTES = PLM_WM_HALF_BITS / PLM_WM_MASK_W;
  localparam int unsigned PLM_WM_BYTE_W = $clog2(PLM_WM_BYTES);

  // Read-modify-write operations a bank keeps open, and the FIFO entries next
  // to the head that one operation can take. The FIFO is interleaved over as
  // many ways as an operation takes entries.
  localparam int unsigned PLM_WM_RMW_OPS = 2;
  localparam int unsigned PLM_WM_FOLD = 4;
  localparam int unsigned PLM_WM_FOLD_W = $clog2(PLM_WM_FOLD + 1);

  // Cycles from a read request to its data on read_data_o
  localparam int unsigned PLM_WM_READ_LATENCY = 3;

  // Corrected bits of one half-row write, and of all banks in one cycle
  localparam int unsigned PLM_WM_COUNT_W = $clog2(PLM_WM_HALF_BITS + 1);
  localparam int unsigned PLM_WM_TOTAL_W = $clog2(PLM_WM_BANKS * PLM_WM_HALF_BITS + 1);

  typedef logic [PLM_WM_SLOT_W-1:0] plm_wm_slot_t;
  typedef logic [PLM_WM_HALFROW_W-1:0] plm_wm_halfrow_t;
  typedef logic [PLM_WM_BANK_W-1:0] plm_wm_bank_t;
  typedef logic [PLM_WM_ADDR_W-1:0] plm_wm_addr_t;
  typedef logic [PLM_WM_HALF_BITS-1:0] plm_wm_half_t;
  typedef logic [PLM_WM_BYTE_W-1:0] plm_wm_byte_t;
  typedef logic [PLM_WM_MASK_W-1:0] plm_wm_mask_t;

  // Queued flip of one byte of one half-row, addressed within its bank
  typedef struct packed {
    plm_wm_addr_t addr;
    plm_wm_byte_t byte_index;
    plm_wm_mask_t mask;
  } plm_wm_entry_t;

  // Bank of half-row w in slot s is (w + 16 * (s mod 2)) mod 32
  function automatic plm_wm_bank_t plm_wm_bank(logic slot_odd, plm_wm_halfrow_t halfrow);
    plm_wm_halfrow_t shift;
    shift = PLM_WM_HALFROW_W'(slot_odd) << (PLM_WM_BANK_W - 1);
    return plm_wm_bank_t'(halfrow + shift);
  endfunction

  // Address of half-row w in slot s is 30 * s + w / 32
  function automatic plm_wm_addr_t plm_wm_addr(plm_wm_slot_t slot, plm_wm_halfrow_t halfrow);
    plm_wm_addr_t base;
    base = plm_wm_addr_t'(slot) * plm_wm_addr_t'(PLM_WM_SLOT_WORDS);
    return base + plm_wm_addr_t'(halfrow >> PLM_WM_BANK_W);
  endfunction

  // Slot of a bank address, the inverse of plm_wm_addr
  function automatic plm_wm_slot_t plm_wm_addr_slot(plm_wm_addr_t addr);
    plm_wm_slot_t slot;
    slot = '0;
    for (int step = 1; step < PLM_BLOCK_SLOTS; step++) begin
      if (32'(addr) >= step * PLM_WM_SLOT_WORDS) slot = PLM_WM_SLOT_W'(step);
    end
    return slot;
  endfunction

  // Arrival half-row on its way to a bank
  typedef struct packed {
    plm_wm_bank_t bank;
    plm_wm_addr_t addr;
    plm_wm_half_t data;
  } plm_wm_write_t;

  // Read request on its way to a bank
  typedef struct packed {
    plm_wm_bank_t bank;
    plm_wm_addr_t addr;
  } plm_wm_read_t;

endpackage
