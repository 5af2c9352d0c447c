// Port fence cover points

module chx_fence_cover
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic cfg_fence_on_degrade,
    input logic [NPORTS-1:0] cfg_admin_enable,
    input rx_link_t [NPORTS-1:0] rx_fence_link,
    input fence_state_e [NPORTS-1:0] fence_state
);

  localparam int unsigned NSTATES = 4;

  // Fence state and link status of the previous cycle
  fence_state_e [NPORTS-1:0] fence_state_q;
  rx_link_t [NPORTS-1:0] rx_fence_link_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_state_q   <= {NPORTS{FENCE_DOWN}};
      rx_fence_link_q <= '0;
    end else begin
      fence_state_q   <= fence_state;
      rx_fence_link_q <= rx_fence_link;
    end
  end

  // Transitions of any port, [from][to]
  logic [NSTATES-1:0][NSTATES-1:0] fence_step;

  always_comb begin
    fence_step = '0;
    for (int unsigned port = 0; port < NPORTS; port++) begin
      fence_step[fence_state_q[port]][fence_state[port]] = 1'b1;
    end
  end

  // Header loss alone takes a port down
  logic header_lost_down;

  always_comb begin
    header_lost_down = 1'b0;
    for (int unsigned port = 0; port < NPORTS; port++) begin
      header_lost_down = header_lost_down
          | (fence_state_q[port] != FENCE_DOWN && fence_state[port] == FENCE_DOWN
             && rx_fence_link_q[port].header_lost && rx_fence_link_q[port].link_up
             && !rx_fence_link_q[port].framing_lost && cfg_admin_enable[port]);
    end
  end

  // Fence transitions
  cover_fence_down_to_resync :
  cover property (@(posedge clk) disable iff (!rst_n) fence_step[FENCE_DOWN][FENCE_RESYNC]);
  cover_fence_resync_to_up :
  cover property (@(posedge clk) disable iff (!rst_n) fence_step[FENCE_RESYNC][FENCE_UP]);
  cover_fence_resync_to_down :
  cover property (@(posedge clk) disable iff (!rst_n) fence_step[FENCE_RESYNC][FENCE_DOWN]);
  cover_fence_up_to_degraded :
  cover property (@(posedge clk) disable iff (!rst_n) fence_step[FENCE_UP][FENCE_DEGRADED]);
  cover_fence_up_to_down :
  cover property (@(posedge clk) disable iff (!rst_n) fence_step[FENCE_UP][FENCE_DOWN]);
  cover_fence_degraded_to_up :
  cover property (@(posedge clk) disable iff (!rst_n) fence_step[FENCE_DEGRADED][FENCE_UP]);
  cover_fence_degraded_to_down :
  cover property (@(posedge clk) disable iff (!rst_n)
      fence_step[FENCE_DEGRADED][FENCE_DOWN] && cfg_fence_on_degrade);
  cover_fence_header_lost_down :
  cover property (@(posedge clk) disable iff (!rst_n) header_lost_down);

endmodule

bind chx_fence chx_fence_cover #(
    .NPORTS(NPORTS)
) u_fence_cover (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_fence_on_degrade(cfg.fence_on_degrade),
    .cfg_admin_enable    (cfg_admin_enable),
    .rx_fence_link       (rx_fence_link),
    .fence_state         (fence_state)
);
