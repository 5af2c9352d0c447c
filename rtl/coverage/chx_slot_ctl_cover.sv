// Slot control cover points

module chx_slot_ctl_cover
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic clk,
    input logic rst_n,
    input answer_t [NPORTS-1:0] slot_answer,
    input logic slot_answer_strobe
);

  // Answer fates of the slot, any input
  logic [FATE_FENCED_SERVED:FATE_FORWARDED] fate_seen;

  always_comb begin
    fate_seen = '0;
    for (int unsigned port = 0; port < NPORTS; port++) begin
      for (int unsigned fate = int'(FATE_FORWARDED); fate <= int'(FATE_FENCED_SERVED); fate++) begin
        fate_seen[fate] = fate_seen[fate]
            | (slot_answer_strobe && slot_answer[port].fate == fate_e'(fate));
      end
    end
  end

  // Fates at the answer slot
  cover_fate_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n) fate_seen[FATE_FORWARDED]);
  cover_fate_empty :
  cover property (@(posedge clk) disable iff (!rst_n) fate_seen[FATE_EMPTY]);
  cover_fate_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) fate_seen[FATE_MISMATCH]);
  cover_fate_header_error :
  cover property (@(posedge clk) disable iff (!rst_n) fate_seen[FATE_HEADER_ERROR]);
  cover_fate_unexpected :
  cover property (@(posedge clk) disable iff (!rst_n) fate_seen[FATE_UNEXPECTED]);
  cover_fate_fenced :
  cover property (@(posedge clk) disable iff (!rst_n) fate_seen[FATE_FENCED]);
  cover_fate_fenced_served :
  cover property (@(posedge clk) disable iff (!rst_n) fate_seen[FATE_FENCED_SERVED]);

endmodule

bind chx_slot_ctl chx_slot_ctl_cover #(
    .NPORTS(NPORTS)
) u_slot_ctl_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .slot_answer       (slot_answer),
    .slot_answer_strobe(slot_answer_strobe)
);
