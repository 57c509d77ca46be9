// ============================================================================
// tb_utm_ram_1rw.sv
// Random test of the one-port RAM wrapper
// ============================================================================

`ifndef RAM_WIDTH
`define RAM_WIDTH 8
`endif
`ifndef RAM_DEPTH
`define RAM_DEPTH 16
`endif
`ifndef RAM_CYCLES
`define RAM_CYCLES 20000
`endif

module tb_utm_ram_1rw;

  localparam int unsigned WIDTH = `RAM_WIDTH;
  localparam int unsigned DEPTH = `RAM_DEPTH;
  localparam int unsigned CYCLES = `RAM_CYCLES;
  localparam int unsigned ADDR_BITS = $clog2(DEPTH);

  logic                 clk;
  logic                 en;
  logic                 we;
  logic [ADDR_BITS-1:0] addr;
  logic [    WIDTH-1:0] wdata;
  logic [    WIDTH-1:0] rdata;

  utm_ram_1rw #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_dut (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wdata),
    .rdata(rdata)
  );

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------

  logic [WIDTH-1:0] model        [DEPTH];
  bit               model_written[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Most accesses go to a few rows so that reads meet recent writes, the
  // rest anywhere, with the first and last rows drawn often
  function automatic logic [ADDR_BITS-1:0] random_addr(logic [ADDR_BITS-1:0] last);
    case ($urandom_range(
      9
    ))
      0:       return '0;
      1:       return ADDR_BITS'(DEPTH - 1);
      2, 3:    return last;
      4, 5:    return ADDR_BITS'($urandom_range(3) % DEPTH);
      default: return ADDR_BITS'($urandom_range(DEPTH - 1));
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus and check
  // --------------------------------------------------------------------------

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    bit                      read_pending;
    logic        [WIDTH-1:0] read_expected;
    int unsigned             read_row;
    int unsigned             checks;
    int unsigned             errors;

    en           = 1'b0;
    we           = 1'b0;
    addr         = '0;
    wdata        = '0;
    read_pending = 1'b0;
    checks       = 0;
    errors       = 0;

    // Inputs change on the falling edge, and read data of the last rising
    // edge is checked there too
    for (int unsigned cycle = 0; cycle < CYCLES + DEPTH + 1; cycle++) begin
      @(negedge clk);

      if (read_pending) begin
        checks++;
        if (rdata !== read_expected) begin
          errors++;
          if (errors <= 10) begin
            $error("row %0d read %h, expected %h", read_row, rdata, read_expected);
          end
        end
      end
      read_pending = 1'b0;

      if (cycle < DEPTH) begin
        // fill every row once
        en    = 1'b1;
        we    = 1'b1;
        addr  = ADDR_BITS'(cycle);
        wdata = random_word();
      end else if (cycle < CYCLES + DEPTH) begin
        en    = $urandom_range(3) != 0;
        we    = $urandom_range(2) == 0;
        addr  = random_addr(addr);
        wdata = random_word();
      end else begin
        en = 1'b0;
      end

      if (en && we) begin
        model[addr]         = wdata;
        model_written[addr] = 1'b1;
      end else if (en && model_written[addr]) begin
        read_pending  = 1'b1;
        read_expected = model[addr];
        read_row      = addr;
      end
    end

    if (checks < CYCLES / 4) begin
      $error("only %0d reads checked", checks);
    end
    if (errors == 0) begin
      $display("tb_utm_ram_1rw WIDTH=%0d DEPTH=%0d: %0d reads checked", WIDTH, DEPTH, checks);
    end
    $finish;
  end

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------

  initial begin
    repeat (2 * (CYCLES + DEPTH) + 100) @(posedge clk);
    $fatal(1, "watchdog: still running after %0d cycles", 2 * (CYCLES + DEPTH) + 100);
  end

endmodule
