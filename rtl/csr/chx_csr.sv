// Configuration and status registers

module chx_csr
  import chx_pkg::*;
  import chx_csr_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input  logic                                         clk,
    // The bound checker samples rst_n in its disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Bits 1:0 of the byte address select a byte lane, which the strobes already give.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [APB_ADDR_W-1:0]               apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                         apb_psel,
    input  logic                                         apb_penable,
    input  logic                                         apb_pwrite,
    input  logic          [APB_DATA_W-1:0]               apb_pwdata,
    input  logic          [APB_STRB_W-1:0]               apb_pstrb,
    // Protection attributes carry no meaning for this slave.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [APB_PROT_W-1:0]               apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [APB_DATA_W-1:0]               apb_prdata,
    output logic                                         apb_pready,
    output logic                                         apb_pslverr,
    input  phase_t                                       slot_phase,
    output cfg_t                                         cfg,
    output cfg_t                                         cfg_staged,
    output logic                                         cfg_apply,
    output logic          [    NPORTS-1:0]               cfg_admin_enable,
    output credit_t       [    NPORTS-1:0][NCLASSES-1:0] cfg_credit_limit,
    output credit_t       [    NPORTS-1:0][NCLASSES-1:0] cfg_staged_credit_limit,
    output logic                                         cfg_latency_apply,
    input  logic                                         slot_none_in_flight,
    input  fence_state_e  [    NPORTS-1:0]               fence_state,
    input  rx_events_t    [    NPORTS-1:0]               rx_csr_events,
    input  slot_events_t  [    NPORTS-1:0]               slot_csr_events,
    input  track_events_t [    NPORTS-1:0]               track_csr_events,
    input  logic          [    NPORTS-1:0]               credit_csr_freed_refused,
    input  logic          [    NPORTS-1:0]               commit_csr_dropped_edge,
    input  logic                                         commit_csr_matching,
    input  logic                                         commit_csr_converged,
    input  logic                                         auction_csr_price_saturated,
    input  logic          [    NPORTS-1:0]               fence_csr_state_change,
    input  logic          [    NPORTS-1:0]               fence_csr_degraded,
    output logic                                         irq
);

  typedef logic [APB_DATA_W-1:0] word_data_t;

  // Global register byte addresses
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] ADDR_APPLY = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOOP_LATENCY = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] ADDR_EPSILON = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] ADDR_WEIGHT = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] ADDR_AGE_THRESHOLD = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] ADDR_VOQ_LIMIT = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] ADDR_WINDOW = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] ADDR_FENCE_CTRL = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] ADDR_ADMIN_ENABLE = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 16'h002C;
  localparam logic [APB_ADDR_W-1:0] ADDR_MATCHINGS = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] ADDR_CONVERGED = 16'h0034;
  localparam logic [APB_ADDR_W-1:0] ADDR_PRICE_SATURATIONS = 16'h0038;
  localparam logic [APB_ADDR_W-1:0] ADDR_PORT_STATE_0 = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] ADDR_PORT_STATE_1 = 16'h0044;
  localparam logic [APB_ADDR_W-1:0] ADDR_VERSION = 16'h004C;

  // Per-port pages, 256 bytes each from 0x1000
  localparam int unsigned PAGE_W = 8;
  localparam logic [PAGE_W-1:0] PORT_PAGE_BASE = 8'h10;
  localparam logic [PAGE_W-1:0] OFFSET_CREDIT_LIMIT = 8'h00;
  localparam logic [PAGE_W-1:0] OFFSET_COUNTER_FIRST = 8'h40;
  localparam int unsigned PORT_SEL_W = $clog2(NPORTS);

  // Field positions and reset values
  localparam word_data_t ID_WORD = {24'h434858, 8'(NPORTS)};
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd0;
  localparam word_data_t VERSION_WORD = {16'h0000, VERSION_MAJOR, VERSION_MINOR};
  localparam int unsigned EPS_MODE_LSB = 0;
  localparam int unsigned EPS_SHIFT_LSB = 4;
  localparam int unsigned EPS_CONST_LSB = 16;
  localparam int unsigned HI_SHIFT_LSB = 0;
  localparam int unsigned BOOST_ADD_LSB = 16;
  localparam int unsigned DEGRADE_LSB = 0;
  localparam int unsigned CLEAR_LSB = 16;
  localparam int unsigned APPLY_GO_BIT = 0;
  localparam int unsigned STATE_W = $bits(fence_state_e);
  localparam int unsigned PORTS_PER_STATE_WORD = APB_DATA_W / STATE_W;

  localparam phase_t PHASE_LAST = phase_t'(CELL_WORDS - 1);

  // Byte lanes of a write
  word_data_t write_mask;

  always_comb begin
    for (int unsigned lane = 0; lane < APB_STRB_W; lane++) begin
      write_mask[lane*8+:8] = {8{apb_pstrb[lane]}};
    end
  end

  function automatic word_data_t merge_lanes(input word_data_t old_word, input word_data_t new_word,
                                             input word_data_t lane_mask);
    return (old_word & ~lane_mask) | (new_word & lane_mask);
  endfunction

  // Access phase
  logic setup_cycle;
  logic access_first;
  logic write_access;
  logic read_access;

  always_comb begin
    setup_cycle  = apb_psel && !apb_penable;
    access_first = apb_psel && apb_penable && !apb_pready;
    write_access = access_first && apb_pwrite;
    read_access  = access_first && !apb_pwrite;
  end

  // Register select, decoded from the address in the setup cycle
  typedef struct packed {
    logic                  apply;
    logic                  loop_latency;
    logic                  epsilon;
    logic                  weight;
    logic                  age_threshold;
    logic                  voq_limit;
    logic                  window;
    logic                  fence_ctrl;
    logic                  admin_enable;
    logic                  irq_status;
    logic                  irq_enable;
    logic                  matchings;
    logic                  converged;
    logic                  price_saturations;
    logic                  credit_limit;
    logic                  port_counter;
    logic                  mapped;
    logic                  read_only;
    logic [PORT_SEL_W-1:0] port;
    counter_sel_t          counter;
  } select_t;

  logic    [APB_ADDR_W-1:0] word_addr;
  logic    [    PAGE_W-1:0] addr_page;
  logic    [    PAGE_W-1:0] addr_offset;
  logic    [    PAGE_W-1:0] port_page_index;
  logic    [    PAGE_W-1:0] counter_offset;
  logic    [    PAGE_W-1:0] counter_word;
  logic                     counter_hit;
  logic                     port_hit;
  select_t                  select_next;

  always_comb begin
    word_addr = {apb_paddr[APB_ADDR_W-1:2], 2'b00};
    addr_page = word_addr[APB_ADDR_W-1-:PAGE_W];
    addr_offset = word_addr[PAGE_W-1:0];
    port_page_index = addr_page - PORT_PAGE_BASE;
    port_hit = addr_page >= PORT_PAGE_BASE && int'(port_page_index) < NPORTS;
    counter_offset = addr_offset - OFFSET_COUNTER_FIRST;
    counter_word = counter_offset >> 2;
    counter_hit = addr_offset >= OFFSET_COUNTER_FIRST && int'(counter_word) < PORT_COUNTERS;
    select_next = '0;
    select_next.port = port_page_index[PORT_SEL_W-1:0];
    // The counter index stays within the counter array at every offset; an unmapped offset
    // selects counter 0, whose word the read path then drops
    select_next.counter = counter_hit ? counter_sel_t'(counter_word) : '0;
    select_next.credit_limit = port_hit && addr_offset == OFFSET_CREDIT_LIMIT;
    select_next.port_counter = port_hit && counter_hit;
    select_next.apply = word_addr == ADDR_APPLY;
    select_next.loop_latency = word_addr == ADDR_LOOP_LATENCY;
    select_next.epsilon = word_addr == ADDR_EPSILON;
    select_next.weight = word_addr == ADDR_WEIGHT;
    select_next.age_threshold = word_addr == ADDR_AGE_THRESHOLD;
    select_next.voq_limit = word_addr == ADDR_VOQ_LIMIT;
    select_next.window = word_addr == ADDR_WINDOW;
    select_next.fence_ctrl = word_addr == ADDR_FENCE_CTRL;
    select_next.admin_enable = word_addr == ADDR_ADMIN_ENABLE;
    select_next.irq_status = word_addr == ADDR_IRQ_STATUS;
    select_next.irq_enable = word_addr == ADDR_IRQ_ENABLE;
    select_next.matchings = word_addr == ADDR_MATCHINGS;
    select_next.converged = word_addr == ADDR_CONVERGED;
    select_next.price_saturations = word_addr == ADDR_PRICE_SATURATIONS;
    select_next.read_only = word_addr == ADDR_ID || word_addr == ADDR_VERSION ||
        word_addr == ADDR_PORT_STATE_0 || word_addr == ADDR_PORT_STATE_1;
    select_next.mapped = select_next.read_only || select_next.apply ||
        select_next.loop_latency || select_next.epsilon || select_next.weight ||
        select_next.age_threshold || select_next.voq_limit || select_next.window ||
        select_next.fence_ctrl || select_next.admin_enable || select_next.irq_status ||
        select_next.irq_enable || select_next.matchings || select_next.converged ||
        select_next.price_saturations || select_next.credit_limit || select_next.port_counter;
  end

  select_t select_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q <= '0;
    end else if (setup_cycle) begin
      select_q <= select_next;
    end
  end

  // Shadow and live configuration
  cfg_t                               shadow_cfg_q;
  logic    [NPORTS-1:0]               shadow_admin_enable_q;
  credit_t [NPORTS-1:0][NCLASSES-1:0] shadow_credit_limit_q;

  // Apply check; the error response covers the refusal
  logic                               apply_pending_q;
  logic                               apply_request;
  logic                               apply_latency_change;
  logic                               request_latency_change;
  logic                               apply_latency_in_range;
  logic                               apply_ports_down;
  logic                               apply_ports_settled;
  logic                               apply_refused;

  // Commit decides a grant set on the scheduled set of a slot's first cycle and strobes it in the slot's
  // last cycle, and slot_ctl counts it in flight from the next. A latency change therefore also waits
  // until every port has read DOWN for the three cycles before its access.
  localparam int unsigned DOWN_SETTLE_CYCLES = 3;
  typedef logic [$clog2(DOWN_SETTLE_CYCLES + 1)-1:0] down_run_t;

  localparam down_run_t DOWN_RUN_SETTLED = down_run_t'(DOWN_SETTLE_CYCLES);

  down_run_t ports_down_run_q;

  // An APPLY pending in the slot of its access holds the same shadows as a second APPLY in that slot,
  // because no write fits between the two, so the second one changes no latency of its own.
  always_comb begin
    apply_request = write_access && select_q.apply && apb_pstrb[APPLY_GO_BIT/8] &&
        apb_pwdata[APPLY_GO_BIT];
    apply_latency_change = shadow_cfg_q.loop_latency != cfg_staged.loop_latency;
    request_latency_change = apply_latency_change && !apply_pending_q;
    apply_latency_in_range = int'(shadow_cfg_q.loop_latency) >= L_MIN &&
        int'(shadow_cfg_q.loop_latency) <= L_MAX;
    apply_ports_down = 1'b1;
    for (int unsigned port = 0; port < NPORTS; port++) begin
      if (fence_state[port] != FENCE_DOWN) begin
        apply_ports_down = 1'b0;
      end
    end
    apply_ports_settled = apply_ports_down && ports_down_run_q == DOWN_RUN_SETTLED;
    apply_refused = !apply_latency_in_range ||
        (request_latency_change && !(apply_ports_settled && slot_none_in_flight));
  end

  // Count the cycles in which every port has read DOWN, up to the settle count. Reset starts it
  // settled, because every port is DOWN in reset and no grant is in flight.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ports_down_run_q <= DOWN_RUN_SETTLED;
    end else if (!apply_ports_down) begin
      ports_down_run_q <= '0;
    end else if (ports_down_run_q != DOWN_RUN_SETTLED) begin
      ports_down_run_q <= ports_down_run_q + 1'b1;
    end
  end

  // Every register select but apply names a mapped, writable register, so a
  // register write needs no error term; this keeps the port-state reduction of
  // the apply check off the counter clears.
  logic access_error;

  always_comb begin
    access_error = !select_q.mapped || (apb_pwrite && select_q.read_only) ||
        (apply_request && apply_refused);
  end

  // Shadow images and writes
  word_data_t latency_word;
  word_data_t epsilon_word;
  word_data_t weight_word;
  word_data_t age_threshold_word;
  word_data_t voq_limit_word;
  word_data_t window_word;
  word_data_t fence_ctrl_word;
  word_data_t admin_enable_word;

  always_comb begin
    latency_word = '0;
    latency_word[LAT_W-1:0] = shadow_cfg_q.loop_latency;
    epsilon_word = '0;
    epsilon_word[EPS_MODE_LSB] = shadow_cfg_q.eps_constant_mode;
    epsilon_word[EPS_SHIFT_LSB+:SHIFT_W] = shadow_cfg_q.eps_shift;
    epsilon_word[EPS_CONST_LSB+:WEIGHT_W] = shadow_cfg_q.eps_const;
    weight_word = '0;
    weight_word[HI_SHIFT_LSB+:SHIFT_W] = shadow_cfg_q.hi_shift;
    weight_word[BOOST_ADD_LSB+:WEIGHT_W] = shadow_cfg_q.boost_add;
    age_threshold_word = '0;
    age_threshold_word[AGE_W-1:0] = shadow_cfg_q.age_threshold;
    voq_limit_word = '0;
    voq_limit_word[OCC_W-1:0] = shadow_cfg_q.voq_limit;
    window_word = '0;
    window_word[DEGRADE_LSB+:WINDOW_W] = shadow_cfg_q.degrade_threshold;
    window_word[CLEAR_LSB+:WINDOW_W] = shadow_cfg_q.clear_threshold;
    fence_ctrl_word = '0;
    fence_ctrl_word[0] = shadow_cfg_q.fence_on_degrade;
    admin_enable_word = '0;
    admin_enable_word[NPORTS-1:0] = shadow_admin_enable_q;
  end

  cfg_t       shadow_cfg_next;
  word_data_t shadow_write_word;

  always_comb begin
    shadow_cfg_next = shadow_cfg_q;
    if (write_access && select_q.loop_latency) begin
      shadow_write_word = merge_lanes(latency_word, apb_pwdata, write_mask);
      shadow_cfg_next.loop_latency = shadow_write_word[LAT_W-1:0];
    end else if (write_access && select_q.epsilon) begin
      shadow_write_word = merge_lanes(epsilon_word, apb_pwdata, write_mask);
      shadow_cfg_next.eps_constant_mode = shadow_write_word[EPS_MODE_LSB];
      shadow_cfg_next.eps_shift = shadow_write_word[EPS_SHIFT_LSB+:SHIFT_W];
      shadow_cfg_next.eps_const = shadow_write_word[EPS_CONST_LSB+:WEIGHT_W];
    end else if (write_access && select_q.weight) begin
      shadow_write_word = merge_lanes(weight_word, apb_pwdata, write_mask);
      shadow_cfg_next.hi_shift = shadow_write_word[HI_SHIFT_LSB+:SHIFT_W];
      shadow_cfg_next.boost_add = shadow_write_word[BOOST_ADD_LSB+:WEIGHT_W];
    end else if (write_access && select_q.age_threshold) begin
      shadow_write_word = merge_lanes(age_threshold_word, apb_pwdata, write_mask);
      shadow_cfg_next.age_threshold = shadow_write_word[AGE_W-1:0];
    end else if (write_access && select_q.voq_limit) begin
      shadow_write_word = merge_lanes(voq_limit_word, apb_pwdata, write_mask);
      shadow_cfg_next.voq_limit = shadow_write_word[OCC_W-1:0];
    end else if (write_access && select_q.window) begin
      shadow_write_word = merge_lanes(window_word, apb_pwdata, write_mask);
      shadow_cfg_next.degrade_threshold = shadow_write_word[DEGRADE_LSB+:WINDOW_W];
      shadow_cfg_next.clear_threshold = shadow_write_word[CLEAR_LSB+:WINDOW_W];
    end else if (write_access && select_q.fence_ctrl) begin
      shadow_write_word = merge_lanes(fence_ctrl_word, apb_pwdata, write_mask);
      shadow_cfg_next.fence_on_degrade = shadow_write_word[0];
    end else begin
      shadow_write_word = '0;
    end
  end

  logic shadow_cfg_write;

  always_comb begin
    shadow_cfg_write = write_access && (select_q.loop_latency || select_q.epsilon ||
        select_q.weight || select_q.age_threshold || select_q.voq_limit || select_q.window ||
        select_q.fence_ctrl);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_cfg_q <= CFG_RESET;
    end else if (shadow_cfg_write) begin
      shadow_cfg_q <= shadow_cfg_next;
    end
  end

  logic [NPORTS-1:0] admin_enable_write;

  always_comb begin
    admin_enable_write = (shadow_admin_enable_q & ~write_mask[NPORTS-1:0]) |
        (apb_pwdata[NPORTS-1:0] & write_mask[NPORTS-1:0]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_admin_enable_q <= '0;
    end else if (write_access && select_q.admin_enable) begin
      shadow_admin_enable_q <= admin_enable_write;
    end
  end

  word_data_t credit_limit_write_word;

  always_comb begin
    credit_limit_write_word =
        merge_lanes(word_data_t'(shadow_credit_limit_q[select_q.port]), apb_pwdata, write_mask);
  end

  for (genvar port = 0; port < NPORTS; port++) begin : g_credit_shadow
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_credit_limit_q[port] <= {NCLASSES{CREDIT_LIMIT_RESET}};
      end else if (write_access && select_q.credit_limit &&
                   select_q.port == PORT_SEL_W'(port)) begin
        shadow_credit_limit_q[port] <= credit_limit_write_word[NCLASSES*CREDIT_W-1:0];
      end
    end
  end

  // Stage the shadows at the next slot boundary, reading them from the shadow flops so that a write
  // in the same cycle is not taken. The live configuration and every unit's copy of a field load the
  // staged set on cfg_apply, in the last cycle of the slot after that, so that a copy placed far from
  // csr changes at the same edge as the live field.
  logic apply_accepted;
  logic apply_stage;
  logic staged_waiting_q;
  logic staged_latency_change_q;
  logic [NPORTS-1:0] staged_admin_enable_q;
  credit_t [NPORTS-1:0][NCLASSES-1:0] staged_credit_limit_q;

  assign cfg_staged_credit_limit = staged_credit_limit_q;

  always_comb begin
    apply_accepted = apply_request && !apply_refused;
    apply_stage = (apply_pending_q || apply_accepted) && slot_phase == PHASE_LAST;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_pending_q <= 1'b0;
    end else if (apply_stage) begin
      apply_pending_q <= 1'b0;
    end else if (apply_accepted) begin
      apply_pending_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_staged <= CFG_RESET;
      staged_admin_enable_q <= '0;
      staged_credit_limit_q <= {NPORTS{{NCLASSES{CREDIT_LIMIT_RESET}}}};
      staged_latency_change_q <= 1'b0;
    end else if (apply_stage) begin
      cfg_staged <= shadow_cfg_q;
      staged_admin_enable_q <= shadow_admin_enable_q;
      staged_credit_limit_q <= shadow_credit_limit_q;
      staged_latency_change_q <= apply_latency_change;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_waiting_q <= 1'b0;
    end else if (apply_stage || cfg_apply) begin
      staged_waiting_q <= apply_stage;
    end
  end

  // Raise the load strobe for the last cycle of the slot after the staging boundary
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_apply <= 1'b0;
    end else begin
      cfg_apply <= staged_waiting_q && slot_phase == PHASE_LAST - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg <= CFG_RESET;
      cfg_admin_enable <= '0;
      cfg_credit_limit <= {NPORTS{{NCLASSES{CREDIT_LIMIT_RESET}}}};
    end else if (cfg_apply) begin
      cfg <= cfg_staged;
      cfg_admin_enable <= staged_admin_enable_q;
      cfg_credit_limit <= staged_credit_limit_q;
    end
  end

  // Latency apply pulse, with the new live latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_latency_apply <= 1'b0;
    end else begin
      cfg_latency_apply <= cfg_apply && staged_latency_change_q;
    end
  end

  // Counter clears
  logic [         NPORTS-1:0][PORT_COUNTERS-1:0] port_counter_clear;
  logic [GLOBAL_COUNTERS-1:0]                    global_counter_clear;

  always_comb begin
    for (int unsigned port = 0; port < NPORTS; port++) begin
      for (int unsigned index = 0; index < PORT_COUNTERS; index++) begin
        port_counter_clear[port][index] = write_access && select_q.port_counter &&
            select_q.port == PORT_SEL_W'(port) && select_q.counter == counter_sel_t'(index);
      end
    end
    global_counter_clear[GLOBAL_MATCHINGS] = write_access && select_q.matchings;
    global_counter_clear[GLOBAL_CONVERGED] = write_access && select_q.converged;
    global_counter_clear[GLOBAL_PRICE_SATURATIONS] = write_access && select_q.price_saturations;
  end

  // Counters
  counter_t [         NPORTS-1:0][PORT_COUNTERS-1:0] port_counter_q;
  counter_t [GLOBAL_COUNTERS-1:0]                    global_counter_q;
  logic     [         NPORTS-1:0]                    port_protocol_event;
  logic     [         NPORTS-1:0]                    port_saturated_q;
  logic                                              global_saturated_q;

  chx_csr_counters #(
      .NPORTS(NPORTS)
  ) u_counters (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .rx_csr_events              (rx_csr_events),
      .slot_csr_events            (slot_csr_events),
      .track_csr_events           (track_csr_events),
      .credit_csr_freed_refused   (credit_csr_freed_refused),
      .commit_csr_dropped_edge    (commit_csr_dropped_edge),
      .commit_csr_matching        (commit_csr_matching),
      .commit_csr_converged       (commit_csr_converged),
      .auction_csr_price_saturated(auction_csr_price_saturated),
      .port_counter_clear         (port_counter_clear),
      .global_counter_clear       (global_counter_clear),
      .port_counter_q             (port_counter_q),
      .global_counter_q           (global_counter_q),
      .port_protocol_event        (port_protocol_event),
      .port_saturated_q           (port_saturated_q),
      .global_saturated_q         (global_saturated_q)
  );

  // Interrupts
  logic                   irq_status_write;
  logic                   irq_enable_write;
  logic       [IRQ_W-1:0] irq_status_q;
  logic       [IRQ_W-1:0] irq_enable_q;
  word_data_t             irq_status_word;
  word_data_t             irq_enable_word;

  chx_csr_irq #(
      .NPORTS(NPORTS)
  ) u_irq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .fence_csr_state_change(fence_csr_state_change),
      .fence_csr_degraded    (fence_csr_degraded),
      .port_protocol_event   (port_protocol_event),
      .port_saturated        (port_saturated_q),
      .global_saturated      (global_saturated_q),
      .status_write          (irq_status_write),
      .enable_write          (irq_enable_write),
      .write_data            (apb_pwdata[IRQ_W-1:0]),
      .write_lanes           (write_mask[IRQ_W-1:0]),
      .irq_status_q          (irq_status_q),
      .irq_enable_q          (irq_enable_q),
      .irq                   (irq)
  );

  always_comb begin
    irq_status_write = write_access && select_q.irq_status;
    irq_enable_write = write_access && select_q.irq_enable;
    irq_status_word = '0;
    irq_status_word[IRQ_W-1:0] = irq_status_q;
    irq_enable_word = '0;
    irq_enable_word[IRQ_W-1:0] = irq_enable_q;
  end

  // Port states, two bits a port
  word_data_t [1:0] port_state_word;

  always_comb begin
    port_state_word = '0;
    for (int unsigned port = 0; port < NPORTS; port++) begin
      port_state_word[port/PORTS_PER_STATE_WORD][(port%PORTS_PER_STATE_WORD)*STATE_W+:STATE_W] =
          fence_state[port];
    end
  end

  // Read data, sampled in the setup cycle in two halves: each port selects its
  // own word next to its counters, the global word is selected beside them
  word_data_t global_read_next;
  word_data_t global_read_q;

  always_comb begin
    global_read_next = '0;
    unique case (word_addr)
      ADDR_ID: global_read_next = ID_WORD;
      ADDR_LOOP_LATENCY: global_read_next = latency_word;
      ADDR_EPSILON: global_read_next = epsilon_word;
      ADDR_WEIGHT: global_read_next = weight_word;
      ADDR_AGE_THRESHOLD: global_read_next = age_threshold_word;
      ADDR_VOQ_LIMIT: global_read_next = voq_limit_word;
      ADDR_WINDOW: global_read_next = window_word;
      ADDR_FENCE_CTRL: global_read_next = fence_ctrl_word;
      ADDR_ADMIN_ENABLE: global_read_next = admin_enable_word;
      ADDR_IRQ_STATUS: global_read_next = irq_status_word;
      ADDR_IRQ_ENABLE: global_read_next = irq_enable_word;
      ADDR_MATCHINGS: global_read_next = global_counter_q[GLOBAL_MATCHINGS];
      ADDR_CONVERGED: global_read_next = global_counter_q[GLOBAL_CONVERGED];
      ADDR_PRICE_SATURATIONS: global_read_next = global_counter_q[GLOBAL_PRICE_SATURATIONS];
      ADDR_PORT_STATE_0: global_read_next = port_state_word[0];
      ADDR_PORT_STATE_1: global_read_next = port_state_word[1];
      ADDR_VERSION: global_read_next = VERSION_WORD;
      default: global_read_next = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_read_q <= '0;
    end else if (setup_cycle) begin
      global_read_q <= global_read_next;
    end
  end

  word_data_t [NPORTS-1:0] port_read_next;
  word_data_t [NPORTS-1:0] port_read_q;

  always_comb begin
    for (int unsigned port = 0; port < NPORTS; port++) begin
      port_read_next[port] = select_next.credit_limit ?
          word_data_t'(shadow_credit_limit_q[port]) : port_counter_q[port][select_next.counter];
    end
  end

  for (genvar port = 0; port < NPORTS; port++) begin : g_port_read
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_read_q[port] <= '0;
      end else if (setup_cycle) begin
        port_read_q[port] <= port_read_next[port];
      end
    end
  end

  word_data_t read_word;

  always_comb begin
    read_word = select_q.credit_limit || select_q.port_counter ? port_read_q[select_q.port] :
        global_read_q;
  end

  // Response, one wait state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_pready <= 1'b0;
    end else begin
      apb_pready <= access_first;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_pslverr <= 1'b0;
    end else begin
      apb_pslverr <= access_first && access_error;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_prdata <= '0;
    end else begin
      apb_prdata <= read_access && !access_error ? read_word : '0;
    end
  end

endmodule
