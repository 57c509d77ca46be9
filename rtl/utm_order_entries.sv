// ============================================================================
// utm_order_entries.sv
// Window entry state and payload
// ============================================================================

module utm_order_entries
  import utm_pkg::*;
  import utm_order_pkg::*;
#(
    parameter int unsigned ENTRIES     = 74,
    parameter int unsigned SOURCES     = 6,
    parameter int unsigned SRC_EXPIRE  = 0,
    parameter int unsigned SRC_CMD     = 1,
    parameter int unsigned SRC_TAKE    = 2,
    parameter int unsigned SRC_HARVEST = 3,
    parameter int unsigned SRC_FENCE   = 4,
    parameter int unsigned SRC_SWEEP   = 5
) (
    input logic clk,
    input logic rst_n,

    // admission, one-hot per source
    input logic       [   SOURCES-1:0][BLOCK_BITS-1:0] enter_block,
    input logic       [   ENTRIES-1:0]                 alloc_cmd,
    input logic       [   ENTRIES-1:0]                 alloc_expire,
    input logic       [   ENTRIES-1:0]                 alloc_harvest,
    input logic       [   ENTRIES-1:0]                 alloc_fence,
    input logic       [   ENTRIES-1:0]                 alloc_sweep,
    input logic                                        cmd_take,
    input logic                                        cmd_wait,
    input win_entry_t                                  cmd_entry,
    input logic       [    D_BITS-1:0]                 stash_offset,
    input logic       [  GEN_BITS-1:0]                 stash_gen,
    input logic       [ TIME_BITS-1:0]                 expire_deadline,
    input op_e                                         sweep_kind,
    input logic       [OWNER_BITS-1:0]                 sweep_owner,

    // waiting STARTs
    input logic [ENTRIES-1:0] take_hit,
    input logic [ENTRIES-1:0] full_hit,

    // leaf cache
    input logic    [ENTRIES-1:0] issue,
    input logic    [ENTRIES-1:0] result_done,
    input logic    [ENTRIES-1:0] result_parked,
    input logic    [ENTRIES-1:0] result_retry,
    input status_e               result_status,
    input logic    [ENTRIES-1:0] fill_ready,

    // merge and completions
    input logic          [ENTRIES-1:0] merge_kill,
    input logic          [ENTRIES-1:0] merge_new,
    input win_cpl_slot_t               merge_slot,
    input logic          [ENTRIES-1:0] cpl_send,
    input logic          [ENTRIES-1:0] merge_send,

    // state
    output logic          [ENTRIES-1:0]                 valid_q,
    output win_state_e    [ENTRIES-1:0]                 state_q,
    output logic          [ENTRIES-1:0]                 replay_q,
    output logic          [ENTRIES-1:0]                 retried_q,
    output logic          [ENTRIES-1:0]                 merged_q,
    output logic          [ENTRIES-1:0]                 cpl_pend_q,
    output logic          [ENTRIES-1:0]                 merge_pend_q,
    output win_entry_t    [ENTRIES-1:0]                 entry_q,
    output logic          [ENTRIES-1:0][BLOCK_BITS-1:0] block_q,
    output status_e       [ENTRIES-1:0]                 status_q,
    output win_cpl_slot_t [ENTRIES-1:0]                 merge_slot_q,
    output logic          [ENTRIES-1:0]                 release_entry
);

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    logic       alloc;
    logic       valid_d;
    win_state_e state_d;
    logic       replay_d;
    logic       retried_d;
    logic       merged_d;
    logic       cpl_pend_d;
    logic       merge_pend_d;
    logic       leaf_status;

    assign alloc = alloc_cmd[i] || alloc_expire[i] || alloc_harvest[i] || alloc_fence[i]
                   || alloc_sweep[i];
    assign release_entry[i] = merge_kill[i]
                              || (state_q[i] == WS_DONE && !cpl_pend_q[i] && !merge_pend_q[i]);
    assign leaf_status = entry_q[i].kind == OP_STOP || entry_q[i].kind == OP_RESTART;

    // --------------------------------------------------------------------------
    // Control
    // --------------------------------------------------------------------------

    always_comb begin
      valid_d      = valid_q[i];
      state_d      = state_q[i];
      replay_d     = replay_q[i];
      retried_d    = retried_q[i];
      merged_d     = merged_q[i];
      cpl_pend_d   = cpl_pend_q[i] && !cpl_send[i];
      merge_pend_d = merge_pend_q[i] && !merge_send[i];

      if (alloc) begin
        valid_d      = 1'b1;
        state_d      = (alloc_cmd[i] && cmd_wait) ? WS_WAIT : WS_IDLE;
        replay_d     = 1'b0;
        retried_d    = 1'b0;
        merged_d     = 1'b0;
        cpl_pend_d   = alloc_cmd[i] && cmd_take;
        merge_pend_d = 1'b0;
      end else if (valid_q[i]) begin
        if (release_entry[i]) begin
          valid_d = 1'b0;
        end
        if (take_hit[i]) begin
          state_d    = WS_IDLE;
          cpl_pend_d = 1'b1;
        end
        if (full_hit[i]) begin
          state_d    = WS_DONE;
          cpl_pend_d = 1'b1;
        end
        if (issue[i]) begin
          state_d   = WS_ISSUED;
          retried_d = 1'b0;
        end
        if (result_done[i]) begin
          state_d  = WS_DONE;
          replay_d = 1'b0;
          if (leaf_status) begin
            cpl_pend_d   = 1'b1;
            merge_pend_d = merged_q[i];
          end
        end
        if (result_parked[i]) begin
          state_d  = WS_PARKED;
          replay_d = 1'b0;
        end
        if (result_retry[i]) begin
          state_d   = WS_IDLE;
          retried_d = 1'b1;
        end
        if (fill_ready[i]) begin
          state_d  = WS_IDLE;
          replay_d = 1'b1;
        end
        if (merge_new[i]) begin
          merged_d = 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[i]      <= 1'b0;
        state_q[i]      <= WS_IDLE;
        replay_q[i]     <= 1'b0;
        retried_q[i]    <= 1'b0;
        merged_q[i]     <= 1'b0;
        cpl_pend_q[i]   <= 1'b0;
        merge_pend_q[i] <= 1'b0;
      end else begin
        valid_q[i]      <= valid_d;
        state_q[i]      <= state_d;
        replay_q[i]     <= replay_d;
        retried_q[i]    <= retried_d;
        merged_q[i]     <= merged_d;
        cpl_pend_q[i]   <= cpl_pend_d;
        merge_pend_q[i] <= merge_pend_d;
      end
    end

    // --------------------------------------------------------------------------
    // Payload
    // --------------------------------------------------------------------------

    always_ff @(posedge clk) begin
      if (alloc_cmd[i]) begin
        entry_q[i] <= cmd_entry;
      end else if (alloc_expire[i]) begin
        entry_q[i].kind     <= OP_EXPIRE;
        entry_q[i].deadline <= expire_deadline;
      end else if (alloc_harvest[i]) begin
        entry_q[i].kind <= OP_HARVEST;
      end else if (alloc_fence[i]) begin
        entry_q[i].kind <= OP_FENCE_CLEAR;
      end else if (alloc_sweep[i]) begin
        entry_q[i].kind  <= sweep_kind;
        entry_q[i].owner <= sweep_owner;
      end else if (take_hit[i]) begin
        entry_q[i].offset <= stash_offset;
        entry_q[i].gen    <= stash_gen;
      end
    end

    // A waiting START keeps a zero handle, which a FULL completion returns.
    always_ff @(posedge clk) begin
      if (alloc_cmd[i] && cmd_wait) begin
        block_q[i] <= '0;
      end else if (alloc || take_hit[i]) begin
        block_q[i] <= alloc_expire[i] ? enter_block[SRC_EXPIRE]
                    : alloc_cmd[i] ? enter_block[SRC_CMD]
                    : alloc_harvest[i] ? enter_block[SRC_HARVEST]
                    : alloc_fence[i] ? enter_block[SRC_FENCE]
                    : alloc_sweep[i] ? enter_block[SRC_SWEEP] : enter_block[SRC_TAKE];
      end
    end

    always_ff @(posedge clk) begin
      if ((alloc_cmd[i] && cmd_take) || take_hit[i]) begin
        status_q[i] <= ST_OK;
      end else if (full_hit[i]) begin
        status_q[i] <= ST_FULL;
      end else if (result_done[i] && leaf_status) begin
        status_q[i] <= result_status;
      end
    end

    always_ff @(posedge clk) begin
      if (merge_new[i]) begin
        merge_slot_q[i] <= merge_slot;
      end
    end
  end

endmodule
