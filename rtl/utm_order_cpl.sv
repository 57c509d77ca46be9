// ============================================================================
// utm_order_cpl.sv
// Window completion pick and send
// ============================================================================

module utm_order_cpl
  import utm_pkg::*;
  import utm_order_pkg::*;
#(
    parameter int unsigned ENTRIES = 74
) (
    input logic clk,
    input logic rst_n,

    // entries
    input  logic          [ENTRIES-1:0]                 cpl_pend,
    input  logic          [ENTRIES-1:0]                 merge_pend,
    input  win_entry_t    [ENTRIES-1:0]                 entry,
    input  logic          [ENTRIES-1:0][BLOCK_BITS-1:0] entry_block,
    input  status_e       [ENTRIES-1:0]                 status,
    input  win_cpl_slot_t [ENTRIES-1:0]                 merge_slot,
    output logic          [ENTRIES-1:0]                 cpl_send,
    output logic          [ENTRIES-1:0]                 merge_send,

    // ingress
    output logic        order_ingress_cpl_valid,
    output completion_t order_ingress_cpl
);

  localparam int unsigned CPL_BITS = $bits(completion_t);

  function automatic logic [ENTRIES-1:0] fill_up(logic [ENTRIES-1:0] vector);
    fill_up = vector;
    for (int shift = 1; shift < ENTRIES; shift *= 2) begin
      fill_up |= fill_up << shift;
    end
  endfunction

  function automatic logic [ENTRIES-1:0] lowest(logic [ENTRIES-1:0] vector);
    return vector & ~(fill_up(vector) << 1);
  endfunction

  logic        [ ENTRIES-1:0] cpl_pending;
  logic        [ ENTRIES-1:0] cpl_upper;
  logic        [ ENTRIES-1:0] cpl_mask_q;
  logic        [ ENTRIES-1:0] cpl_pick;
  logic        [ ENTRIES-1:0] cpl_from;
  logic                       cpl_any;
  logic                       cpl_second;
  completion_t [ ENTRIES-1:0] cpl_entry;
  logic        [CPL_BITS-1:0] cpl_bits;

  // Round robin from a mask of the entries at or after the pointer. The pick
  // stays one-hot, so it selects the completion with one AND-OR level.
  assign cpl_pending = cpl_pend | merge_pend;
  assign cpl_upper   = cpl_pending & cpl_mask_q;
  assign cpl_any     = |cpl_pending;
  assign cpl_pick    = |cpl_upper ? lowest(cpl_upper) : lowest(cpl_pending);
  assign cpl_second  = |(cpl_pick & merge_pend);
  assign merge_send  = cpl_pick & merge_pend;
  assign cpl_send    = cpl_pick & ~merge_pend;
  assign cpl_from    = fill_up(cpl_pick);

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      cpl_entry[i].port = merge_pend[i] ? merge_slot[i].port : entry[i].port;
      cpl_entry[i].rob = merge_pend[i] ? merge_slot[i].rob : entry[i].rob;
      cpl_entry[i].status = status[i];
      cpl_entry[i].handle = '{
          gen: entry[i].gen,
          slot: HSLOT_BITS'({entry_block[i], entry[i].offset})
      };
    end
    cpl_bits = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (cpl_pick[i]) cpl_bits |= cpl_entry[i];
    end
  end

  // The pointer stays on a merged entry until its second completion has left.
  // Past the last entry the mask is empty, which restarts the search at 0.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_ingress_cpl_valid <= 1'b0;
      cpl_mask_q              <= '1;
    end else begin
      order_ingress_cpl_valid <= cpl_any;
      if (cpl_any) begin
        cpl_mask_q <= cpl_second ? cpl_from : cpl_from << 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_any) begin
      order_ingress_cpl <= completion_t'(cpl_bits);
    end
  end

endmodule
