// Register block assertions

module chx_csr_checker
  import chx_pkg::*;
  import chx_csr_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        apb_psel,
    input logic                                        apb_penable,
    input logic         [APB_DATA_W-1:0]               apb_prdata,
    input logic                                        apb_pready,
    input logic                                        apb_pslverr,
    input phase_t                                      slot_phase,
    input cfg_t                                        cfg,
    input cfg_t                                        cfg_staged,
    input logic                                        cfg_apply,
    input logic         [    NPORTS-1:0]               cfg_admin_enable,
    input credit_t      [    NPORTS-1:0][NCLASSES-1:0] cfg_credit_limit,
    input logic                                        cfg_latency_apply,
    input fence_state_e [    NPORTS-1:0]               fence_state,
    input logic                                        slot_none_in_flight,
    input logic                                        apply_request,
    input logic                                        request_latency_change,
    input logic                                        apply_latency_in_range,
    input logic                                        apply_refused,
    input counter_sel_t                                read_counter
);

  localparam phase_t PHASE_FIRST = '0;
  localparam phase_t PHASE_LAST = phase_t'(CELL_WORDS - 1);

  // Checks start after the first reset: before it, random initial state can look like an access in flight.
  // The initial value exists in simulation only, as this checker does.
  logic armed = 1'b0;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  // APB response
  assert property (@(posedge clk) disable iff (!rst_n || !armed) apb_pready |-> $past(
      apb_psel && apb_penable && !apb_pready
  ))
  else $error("csr: PREADY without an access in the previous cycle");

  assert property (@(posedge clk) disable iff (!rst_n || !armed) apb_pready |=> !apb_pready)
  else $error("csr: PREADY high for two cycles");

  assert property (@(posedge clk) disable iff (!rst_n || !armed) apb_pslverr |-> apb_pready)
  else $error("csr: PSLVERR without PREADY");

  assert property (@(posedge clk) disable iff (!rst_n || !armed) apb_pslverr |-> apb_prdata == '0)
  else $error("csr: read data %h with PSLVERR", apb_prdata);

  // The read path's counter index names a counter at every address, mapped or not
  assert property (@(posedge clk) disable iff (!rst_n || !armed) int'(read_counter) < PORT_COUNTERS)
  else $error("csr: read path indexes counter %0d of %0d", read_counter, PORT_COUNTERS);

  // Live configuration moves only at a slot boundary
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !$stable(
      cfg
  ) || !$stable(
      cfg_admin_enable
  ) || !$stable(
      cfg_credit_limit
  ) |-> slot_phase == PHASE_FIRST)
  else $error("csr: live configuration changed in phase %0d", slot_phase);

  // The live set loads only on the apply strobe, in the last cycle of a slot
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      cfg_apply |-> slot_phase == PHASE_LAST)
  else $error("csr: cfg_apply in phase %0d", slot_phase);

  assert property (@(posedge clk) disable iff (!rst_n || !armed) !$stable(
      cfg
  ) || !$stable(
      cfg_admin_enable
  ) || !$stable(
      cfg_credit_limit
  ) |-> $past(
      cfg_apply
  ))
  else $error("csr: live configuration changed without cfg_apply");

  assert property (@(posedge clk) disable iff (!rst_n || !armed) $past(
      cfg_apply
  ) |-> cfg == $past(
      cfg_staged
  ))
  else $error("csr: live configuration differs from the staged set after cfg_apply");

  // The staged set moves at a slot boundary, and at least a slot before the strobe that loads it
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !$stable(
      cfg_staged
  ) |-> slot_phase == PHASE_FIRST)
  else $error("csr: staged configuration changed in phase %0d", slot_phase);

  assert property (@(posedge clk) disable iff (!rst_n || !armed) cfg_latency_apply |-> $past(
      cfg_apply
  ))
  else $error("csr: latency apply without cfg_apply");

  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      cfg_latency_apply |-> slot_phase == PHASE_FIRST &&
      int'(cfg.loop_latency) >= L_MIN && int'(cfg.loop_latency) <= L_MAX)
  else $error("csr: latency apply to %0d in phase %0d", cfg.loop_latency, slot_phase);

  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      cfg_latency_apply |-> cfg.loop_latency != $past(
      cfg.loop_latency
  ))
  else $error("csr: latency apply without a latency change");

  // Every port DOWN in each of the three cycles before an access, a reset counting as DOWN
  localparam int unsigned DOWN_WINDOW = 3;

  logic ports_down;
  logic [DOWN_WINDOW-1:0] ports_down_history_q;

  always_comb begin
    ports_down = 1'b1;
    for (int unsigned port = 0; port < NPORTS; port++) begin
      if (fence_state[port] != FENCE_DOWN) begin
        ports_down = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ports_down_history_q <= '1;
    end else begin
      ports_down_history_q <= {ports_down_history_q[DOWN_WINDOW-2:0], ports_down};
    end
  end

  // A latency change in range is refused exactly when a port was up in the window or a grant is in flight
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      apply_request && request_latency_change && apply_latency_in_range
      |-> apply_refused == !(ports_down && &ports_down_history_q && slot_none_in_flight))
  else
    $error(
        "csr: latency change refused %0b with ports down %0b, history %b, none in flight %0b",
        apply_refused,
        ports_down,
        ports_down_history_q,
        slot_none_in_flight
    );

endmodule

bind chx_csr chx_csr_checker #(
    .NPORTS(NPORTS)
) u_csr_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .apb_psel              (apb_psel),
    .apb_penable           (apb_penable),
    .apb_prdata            (apb_prdata),
    .apb_pready            (apb_pready),
    .apb_pslverr           (apb_pslverr),
    .slot_phase            (slot_phase),
    .cfg                   (cfg),
    .cfg_staged            (cfg_staged),
    .cfg_apply             (cfg_apply),
    .cfg_admin_enable      (cfg_admin_enable),
    .cfg_credit_limit      (cfg_credit_limit),
    .cfg_latency_apply     (cfg_latency_apply),
    .fence_state           (fence_state),
    .slot_none_in_flight   (slot_none_in_flight),
    .apply_request         (apply_request),
    .request_latency_change(request_latency_change),
    .apply_latency_in_range(apply_latency_in_range),
    .apply_refused         (apply_refused),
    .read_counter          (select_next.counter)
);
