// ============================================================================
// utm_csr_errors.sv
// Error interrupt, error log and error count
// ============================================================================

module utm_csr_errors
  import utm_pkg::*;
  import utm_csr_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             write_valid,
    // the owner field is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  reg_write_t                       write,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             lcache_csr_err_valid,
    input  err_report_t                      lcache_csr_err,
    input  logic                             evq_csr_err_valid,
    input  err_report_t                      evq_csr_err,
    output logic                             irq_status,
    output logic                             irq_enable,
    output logic                             irq_error,
    output err_report_t                      error_log,
    output logic        [AXIL_DATA_BITS-1:0] error_count
);

  localparam int unsigned DATA_BITS = AXIL_DATA_BITS;

  logic                        irq_status_q;
  logic                        irq_enable_q;
  logic                        irq_clear;
  logic                        error_any;
  err_report_t                 error_first;
  logic        [  DATA_BITS:0] error_sum;
  logic        [          1:0] error_new_q;
  logic        [DATA_BITS-1:0] error_count_q;
  err_report_t                 error_log_q;

  assign irq_clear   = write_valid && write.name == REG_IRQ_STATUS && write.data[0];
  assign error_any   = lcache_csr_err_valid || evq_csr_err_valid;
  assign error_first = lcache_csr_err_valid ? lcache_csr_err : evq_csr_err;
  assign error_sum   = {1'b0, error_count_q} + (DATA_BITS + 1)'(error_new_q);

  // IRQ_STATUS[0] doubles as ERR_INFO.valid. An error in the cycle of a
  // clear is the first error after it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q  <= 1'b0;
      irq_enable_q  <= 1'b0;
      error_new_q   <= '0;
      error_count_q <= '0;
      error_log_q   <= '0;
    end else begin
      if (error_any || irq_clear) begin
        irq_status_q <= error_any;
      end
      if (write_valid && write.name == REG_IRQ_ENABLE) begin
        irq_enable_q <= write.data[0];
      end
      // the count follows the reports one cycle later
      error_new_q <= 2'({1'b0, lcache_csr_err_valid} + {1'b0, evq_csr_err_valid});
      if (error_new_q != '0) begin
        error_count_q <= error_sum[DATA_BITS] ? '1 : error_sum[DATA_BITS-1:0];
      end
      if (error_any && (!irq_status_q || irq_clear)) begin
        error_log_q <= error_first;
      end
    end
  end

  assign irq_status  = irq_status_q;
  assign irq_enable  = irq_enable_q;
  assign irq_error   = irq_status_q && irq_enable_q;
  assign error_log   = error_log_q;
  assign error_count = error_count_q;

endmodule
