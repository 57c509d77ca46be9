// ============================================================================
// utm_ingress_rob.sv
// Response reorder buffer of one command port
// ============================================================================

module utm_ingress_rob
  import utm_pkg::*;
  import utm_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // slot reservation at arbitration
    input  logic                reserve,
    output logic [ROB_BITS-1:0] reserve_index,
    output logic                full,

    // command outcome at commit
    input logic                     commit_valid,
    input logic      [ROB_BITS-1:0] commit_index,
    input rob_meta_t                commit_meta,
    input logic                     commit_reject,
    input status_e                  commit_status,

    // window completion
    input  logic                     cpl_valid,
    input  logic      [ROB_BITS-1:0] cpl_index,
    input  status_e                  cpl_status,
    input  handle_t                  cpl_handle,
    output rob_meta_t                cpl_meta,

    // response stream
    output logic        m_rsp_tvalid,
    input  logic        m_rsp_tready,
    output logic [63:0] m_rsp_tdata,

    // owner of the response on the stream
    output logic                  rsp_counted,
    output logic [OWNER_BITS-1:0] rsp_owner
);

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------

  rob_meta_t                  meta_q         [RSP_DEPTH];
  status_e                    status_q       [RSP_DEPTH];
  logic      [ RSP_DEPTH-1:0] filled_q;
  logic      [  ROB_BITS-1:0] head_q;
  logic      [  ROB_BITS-1:0] tail_q;
  logic      [    ROB_BITS:0] used_q;
  logic                       out_valid_q;
  rsp_beat_t                  out_q;
  logic                       out_counted_q;
  logic      [OWNER_BITS-1:0] out_owner_q;
  logic                       load;
  logic                       cpl_new_handle;

  assign cpl_meta       = meta_q[cpl_index];
  assign cpl_new_handle = cpl_meta.is_start && cpl_status == ST_OK;

  always_ff @(posedge clk) begin
    for (int i = 0; i < RSP_DEPTH; i++) begin
      if (commit_valid && commit_index == ROB_BITS'(i)) begin
        meta_q[i] <= commit_meta;
      end else if (cpl_valid && cpl_index == ROB_BITS'(i) && cpl_new_handle) begin
        meta_q[i].handle <= cpl_handle;
      end

      if (commit_valid && commit_index == ROB_BITS'(i)) begin
        status_q[i] <= commit_status;
      end else if (cpl_valid && cpl_index == ROB_BITS'(i)) begin
        status_q[i] <= cpl_status;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Pointers and fill state
  // --------------------------------------------------------------------------

  assign load          = filled_q[head_q] && (!out_valid_q || m_rsp_tready);
  assign reserve_index = tail_q;
  assign full          = used_q == (ROB_BITS + 1)'(RSP_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_q <= '0;
      head_q   <= '0;
      tail_q   <= '0;
      used_q   <= '0;
    end else begin
      for (int i = 0; i < RSP_DEPTH; i++) begin
        if (commit_valid && commit_reject && commit_index == ROB_BITS'(i)) begin
          filled_q[i] <= 1'b1;
        end else if (cpl_valid && cpl_index == ROB_BITS'(i)) begin
          filled_q[i] <= 1'b1;
        end else if (load && head_q == ROB_BITS'(i)) begin
          filled_q[i] <= 1'b0;
        end
      end
      if (reserve) begin
        tail_q <= tail_q + 1'b1;
      end
      if (load) begin
        head_q <= head_q + 1'b1;
      end
      if (reserve != load) begin
        used_q <= reserve ? used_q + 1'b1 : used_q - 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Response register
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q <= 1'b1;
    end else if (m_rsp_tready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_q.handle   <= meta_q[head_q].handle;
      out_q.cookie   <= meta_q[head_q].cookie;
      out_q.reserved <= '0;
      out_q.status   <= status_q[head_q];
      out_counted_q  <= meta_q[head_q].counted;
      out_owner_q    <= meta_q[head_q].owner;
    end
  end

  assign m_rsp_tvalid = out_valid_q;
  assign m_rsp_tdata  = out_q;
  assign rsp_counted  = out_counted_q;
  assign rsp_owner    = out_owner_q;

endmodule
