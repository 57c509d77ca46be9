// ============================================================================
// tb_utm_ram_1r1w.sv
// Random test of the one-read one-write RAM wrapper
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

module tb_utm_ram_1r1w;

  localparam int unsigned WIDTH = `RAM_WIDTH;
  localparam int unsigned DEPTH = `RAM_DEPTH;
  localparam int unsigned CYCLES = `RAM_CYCLES;
  localparam int unsigned ADDR_BITS = $clog2(DEPTH);

  logic                 clk;
  logic                 rd_en;
  logic [ADDR_BITS-1:0] rd_addr;
  logic [    WIDTH-1:0] rd_data;
  logic                 wr_en;
  logic [ADDR_BITS-1:0] wr_addr;
  logic [    WIDTH-1:0] wr_data;

  utm_ram_1r1w #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_dut (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data)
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

  // Reads follow the last write often, so that a row written in one cycle
  // is read in the next
  function automatic logic [ADDR_BITS-1:0] random_addr(logic [ADDR_BITS-1:0] near);
    case ($urandom_range(
      9
    ))
      0:       return '0;
      1:       return ADDR_BITS'(DEPTH - 1);
      2, 3, 4: return near;
      5:       return ADDR_BITS'($urandom_range(3) % DEPTH);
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
    int unsigned             collisions;
    int unsigned             errors;

    rd_en        = 1'b0;
    rd_addr      = '0;
    wr_en        = 1'b0;
    wr_addr      = '0;
    wr_data      = '0;
    read_pending = 1'b0;
    checks       = 0;
    collisions   = 0;
    errors       = 0;

    for (int unsigned cycle = 0; cycle < CYCLES + DEPTH + 1; cycle++) begin
      @(negedge clk);

      if (read_pending) begin
        checks++;
        if (rd_data !== read_expected) begin
          errors++;
          if (errors <= 10) begin
            $error("row %0d read %h, expected %h", read_row, rd_data, read_expected);
          end
        end
      end
      read_pending = 1'b0;

      if (cycle < DEPTH) begin
        // fill every row once, reading the row behind
        wr_en   = 1'b1;
        wr_addr = ADDR_BITS'(cycle);
        wr_data = random_word();
        rd_en   = cycle > 0;
        rd_addr = ADDR_BITS'(cycle - 1);
      end else if (cycle < CYCLES + DEPTH) begin
        rd_en   = $urandom_range(3) != 0;
        rd_addr = random_addr(wr_addr);
        wr_en   = $urandom_range(2) != 0;
        wr_addr = random_addr(rd_addr);
        wr_data = random_word();
      end else begin
        rd_en = 1'b0;
        wr_en = 1'b0;
      end

      // A read of the row written in the same cycle is undefined
      if (rd_en && wr_en && rd_addr == wr_addr) begin
        collisions++;
      end else if (rd_en && model_written[rd_addr]) begin
        read_pending  = 1'b1;
        read_expected = model[rd_addr];
        read_row      = rd_addr;
      end

      if (wr_en) begin
        model[wr_addr]         = wr_data;
        model_written[wr_addr] = 1'b1;
      end
    end

    if (checks < CYCLES / 4) begin
      $error("only %0d reads checked", checks);
    end
    if (collisions == 0) begin
      $error("no read met a write of its row");
    end
    if (errors == 0) begin
      $display("tb_utm_ram_1r1w WIDTH=%0d DEPTH=%0d: %0d reads checked, %0d collisions", WIDTH,
               DEPTH, checks, collisions);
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
