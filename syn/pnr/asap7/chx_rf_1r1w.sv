// Register file on ASAP7 register-file macros

module chx_rf_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);

  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam int unsigned MACRO_MIN_DEPTH = 64;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_DEPTH = DEPTH <= 64 ? 64 : 128;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

  // Keep a small array in flops. One that fills a macro's depth goes to the macros even under
  // 4,096 bits, because the macro is far smaller than the flops and their read mux.
  if (DEPTH < MACRO_MIN_DEPTH && DEPTH * WIDTH <= MACRO_MIN_BITS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    // Write port
    always_ff @(posedge clk) begin
      if (write_enable) begin
        mem[write_addr] <= write_data;
      end
    end

    // Registered read
    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= mem[read_addr];
      end
    end
  end else begin : g_macros
    logic [MACRO_ADDR_W-1:0] macro_write_addr;
    logic [MACRO_ADDR_W-1:0] macro_read_addr;
    logic [    PADDED_W-1:0] macro_write_data;
    // The last column pads the word, and its top bits are never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [    PADDED_W-1:0] macro_read_data;
    /* verilator lint_on UNUSEDSIGNAL */

    // Widen address and data to the macro shape
    assign macro_write_addr = MACRO_ADDR_W'(write_addr);
    assign macro_read_addr  = MACRO_ADDR_W'(read_addr);
    assign macro_write_data = PADDED_W'(write_data);
    assign read_data        = macro_read_data[WIDTH-1:0];

    // Reject shapes the macros cannot hold
    if (DEPTH > 128) begin : g_too_deep
      $error("chx_rf_1r1w: no ASAP7 register file is deeper than 128 words");
    end

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      if (MACRO_DEPTH == 64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (read_enable),
            .raddr_in (macro_read_addr),
            .rdata_out(macro_read_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (write_enable),
            .waddr_in (macro_write_addr),
            .wdata_in (macro_write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end else begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (read_enable),
            .raddr_in (macro_read_addr),
            .rdata_out(macro_read_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (write_enable),
            .waddr_in (macro_write_addr),
            .wdata_in (macro_write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end
  end

endmodule
