// Multicast group table

module chx_mc_track_groups
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8,
    parameter int unsigned READ_PORTS = NPORTS / 4
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   write_strobe,
    input  mc_group_t                              write_index,
    input  logic      [    NPORTS-1:0]             write_outputs,
    input  mc_group_t [READ_PORTS-1:0]             read_index,
    output logic      [READ_PORTS-1:0][NPORTS-1:0] read_outputs
);

  // Register the write, which arrives from csr across the die
  logic write_q;
  mc_group_t write_index_q;
  logic [NPORTS-1:0] write_outputs_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else begin
      write_q <= write_strobe;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q   <= '0;
      write_outputs_q <= '0;
    end else if (write_strobe) begin
      write_index_q   <= write_index;
      write_outputs_q <= write_outputs;
    end
  end

  // One slice of 128 groups per output
  logic [NPORTS-1:0][MC_GROUPS-1:0] table_q;
  logic [READ_PORTS-1:0][NPORTS-1:0] read_outputs_q;

  for (genvar output_port = 0; output_port < NPORTS; output_port++) begin : g_output

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_q[output_port] <= '0;
      end else if (write_q) begin
        table_q[output_port][write_index_q] <= write_outputs_q[output_port];
      end
    end

    // Read each port's group
    for (genvar port = 0; port < READ_PORTS; port++) begin : g_read
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_outputs_q[port][output_port] <= 1'b0;
        end else begin
          read_outputs_q[port][output_port] <= table_q[output_port][read_index[port]];
        end
      end
    end

  end

  assign read_outputs = read_outputs_q;

endmodule
