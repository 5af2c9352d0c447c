// Churu-XBAR shared definitions

package chx_pkg;

  // Build limits
  localparam int unsigned PORT_W = 5;
  localparam int unsigned NCLASSES = 2;
  localparam int unsigned CLASS_W = 1;
  localparam int unsigned CLASS_HI = 0;
  localparam int unsigned CLASS_LO = 1;

  // Cell and slot
  localparam int unsigned WORD_W = 512;
  localparam int unsigned WORD_BYTES = WORD_W / 8;
  localparam int unsigned CELL_WORDS = 4;
  localparam int unsigned CELL_BYTES = CELL_WORDS * WORD_BYTES;
  localparam int unsigned PHASE_W = 2;
  localparam int unsigned SLOT_W = 16;
  localparam int unsigned HDR_BYTES = 16;
  localparam int unsigned HDR_FIELD_BYTES = 14;
  localparam int unsigned HDR_FIELD_W = HDR_FIELD_BYTES * 8;
  localparam int unsigned HDR_W = HDR_BYTES * 8;
  localparam int unsigned CRC16_W = 16;
  localparam int unsigned CRC32_W = 32;
  localparam int unsigned PAYLOAD_FIRST_BYTE = HDR_BYTES;
  localparam logic [CRC16_W-1:0] CRC16_POLY = 16'h1021;
  localparam logic [CRC16_W-1:0] CRC16_INIT = 16'hFFFF;

  // Field widths
  localparam int unsigned OCC_W = 12;
  localparam int unsigned CREDIT_W = 16;
  localparam int unsigned WEIGHT_W = 13;
  localparam int unsigned PRICE_W = 18;
  localparam int unsigned STAMP_W = 8;
  localparam int unsigned AGE_W = 12;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned CNT_W = 32;
  localparam int unsigned MATCH_WEIGHT_W = WEIGHT_W + PORT_W;
  localparam logic [WEIGHT_W-1:0] WEIGHT_MAX = '1;
  localparam logic [PRICE_W-1:0] PRICE_MAX = '1;

  // Loop latency and grant history
  localparam int unsigned L_MIN = 2;
  localparam int unsigned L_MAX = 64;
  localparam int unsigned LAT_W = 7;
  localparam int unsigned HIST_DEPTH = 128;
  localparam int unsigned HIST_ADDR_W = 7;
  localparam int unsigned INFLIGHT_W = 8;

  // Fixed fabric delays
  localparam int unsigned TX_PHASE = 3;
  localparam int unsigned GRANT_EST_MAX = 6;
  // Commit: cycles from a matching's strobe (phase 3 of slot m) to its grant strobe, and the tx slot
  // of those grants counted from m
  localparam int unsigned COMMIT_CYCLES = 8;
  localparam int unsigned COMMIT_TX_SLOT_AHEAD = 3;

  // Auction
  localparam int unsigned NCONTEXTS = 4;
  localparam int unsigned CTX_W = 2;
  localparam int unsigned NITER = 4;
  localparam int unsigned STAGES = 4;

  // Multicast: sequence numbers, groups, known range and active window per input and class
  localparam int unsigned MC_SEQ_W = 8;
  localparam int unsigned MC_SEQ_CHECK_W = PORT_W;
  localparam int unsigned MC_GROUPS = 128;
  localparam int unsigned MC_GROUP_W = 7;
  localparam int unsigned MC_KNOWN = 64;
  localparam int unsigned MC_KNOWN_W = 6;
  localparam int unsigned MC_WINDOW = 4;
  localparam int unsigned MC_WINDOW_W = 2;

  // Error window
  localparam int unsigned WINDOW_CELLS = 1024;
  localparam int unsigned WINDOW_W = 11;
  localparam int unsigned HDR_LOSS_SLOTS = 3;
  localparam int unsigned FRAMING_LOSS_SLOTS = 2;
  localparam int unsigned GOOD_HDR_TO_RESYNC = 2;

  // APB
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;
  localparam int unsigned APB_PROT_W = 3;

  // Scalar types
  typedef logic [PORT_W-1:0] port_t;
  typedef logic [CLASS_W-1:0] class_t;
  typedef logic [OCC_W-1:0] occ_t;
  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic [PRICE_W-1:0] price_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [AGE_W-1:0] age_t;
  typedef logic [LAT_W-1:0] latency_t;
  typedef logic [WINDOW_W-1:0] window_t;
  typedef logic [CTX_W-1:0] ctx_t;
  typedef logic [MATCH_WEIGHT_W-1:0] match_weight_t;
  typedef logic [MC_SEQ_W-1:0] mc_seq_t;
  typedef logic [MC_GROUP_W-1:0] mc_group_t;

  typedef enum logic [1:0] {
    CELL_IDLE  = 2'd0,
    CELL_DATA  = 2'd1,
    CELL_RSVD2 = 2'd2,
    CELL_RSVD3 = 2'd3
  } cell_type_e;

  typedef enum logic [1:0] {
    FENCE_DOWN = 2'd0,
    FENCE_RESYNC = 2'd1,
    FENCE_UP = 2'd2,
    FENCE_DEGRADED = 2'd3
  } fence_state_e;

  // Fate of the cell at an answer slot, per input port
  typedef enum logic [2:0] {
    FATE_NONE = 3'd0,
    FATE_FORWARDED = 3'd1,
    FATE_EMPTY = 3'd2,
    FATE_MISMATCH = 3'd3,
    FATE_HEADER_ERROR = 3'd4,
    FATE_UNEXPECTED = 3'd5,
    FATE_FENCED = 3'd6,
    // Dropped by the fence although the cell matches its grant; the card served it, so the
    // tracker keeps the grant charged
    FATE_FENCED_SERVED = 3'd7
  } fate_e;

  // Uplink header fields, header bit 8k+j is bit j of cell byte k
  typedef struct packed {
    logic   valid;
    port_t  port;
    class_t cls;
    occ_t   occupancy;
    occ_t   grant_count;
  } report_t;

  // MC report of one unreleased MC cell of the card
  typedef struct packed {
    logic      valid;
    class_t    cls;
    mc_seq_t   seq;
    mc_group_t group;
  } mc_report_t;

  typedef struct packed {
    logic [1:0] reserved;
    cell_type_e cell_type;
    port_t dest;
    class_t cls;
    stamp_t stamp;
    report_t report_a;
    report_t report_b;
    credit_t [NCLASSES-1:0] freed;
  } up_hdr_t;

  // Downlink header fields
  typedef struct packed {
    logic degraded;
    logic pcs_error;
    logic crc_error;
  } marks_t;

  typedef struct packed {
    logic   valid;
    port_t  port;
    class_t cls;
    stamp_t stamp;
  } grant_field_t;

  typedef struct packed {
    logic [19:0] reserved;
    cell_type_e cell_type;
    port_t source;
    class_t cls;
    marks_t marks;
    grant_field_t grant;
    fence_state_e fence_state;
    credit_t [NCLASSES-1:0] delivered;
    credit_t [NCLASSES-1:0] freed;
  } down_hdr_t;

  // link_rx: header status of the cell aligned to a crossbar slot
  typedef struct packed {
    logic present;
    logic header_ok;
    cell_type_e cell_type;
    port_t dest;
    class_t cls;
    stamp_t stamp;
  } rx_cell_t;

  // link_rx: payload verdict of that cell, one slot later
  typedef struct packed {
    logic crc_error;
    logic pcs_error;
  } rx_payload_t;

  // link_rx: link status to fence, for the current slot
  typedef struct packed {
    logic link_up;
    logic good_header;
    logic framing_lost;
    logic header_lost;
    logic degraded;
    logic window_bad;
    logic window_good;
  } rx_link_t;

  // commit: grant of one input for one tx slot
  typedef struct packed {
    logic   valid;
    port_t  port;
    class_t cls;
  } grant_t;

  // slot_ctl: outcome of one answer slot for one input port
  typedef struct packed {
    logic   granted;
    port_t  port;
    class_t cls;
    fate_e  fate;
  } answer_t;

  // slot_ctl to xbar: route of one output for one slot
  typedef struct packed {
    logic   valid;
    port_t  source;
    class_t cls;
  } route_t;

  // req_track to weight: new estimate of one VOQ
  typedef struct packed {
    logic   valid;
    port_t  port;
    class_t cls;
    occ_t   estimate;
    logic   boost;
  } est_update_t;

  // auction to commit: one finished matching
  typedef struct packed {
    logic valid;
    ctx_t context_id;
    logic converged;
    weight_t epsilon;
    match_weight_t weight;
  } match_info_t;

  // Counter events, one-cycle pulses per port
  typedef struct packed {
    logic cell_received;
    logic header_error;
    logic framing_error;
    logic payload_error;
    logic pcs_error;
  } rx_events_t;

  typedef struct packed {
    logic forwarded;
    logic empty_slot;
    logic mismatch;
    logic header_error;
    logic unexpected;
    logic fenced;
  } slot_events_t;

  typedef struct packed {
    logic reconcile;
    logic occupancy_clamp;
    logic bad_report_port;
  } track_events_t;

  // Live configuration shared by every unit
  typedef struct packed {
    latency_t loop_latency;
    logic eps_constant_mode;
    logic [SHIFT_W-1:0] eps_shift;
    weight_t eps_const;
    logic [SHIFT_W-1:0] hi_shift;
    age_t age_threshold;
    weight_t boost_add;
    occ_t voq_limit;
    window_t degrade_threshold;
    window_t clear_threshold;
    logic fence_on_degrade;
  } cfg_t;

  // Register map reset values of the live configuration, in field order. The pattern is positional
  // because the gate-level reset check compiles this package with Icarus, which takes no field names.
  localparam cfg_t CFG_RESET = '{
      latency_t'(8),  // loop_latency
      1'b0,  // eps_constant_mode
      SHIFT_W'(8),  // eps_shift
      weight_t'(1),  // eps_const
      SHIFT_W'(1),  // hi_shift
      age_t'(256),  // age_threshold
      weight_t'(1024),  // boost_add
      occ_t'(4095),  // voq_limit
      window_t'(64),  // degrade_threshold
      window_t'(8),  // clear_threshold
      1'b0  // fence_on_degrade
  };
  localparam credit_t CREDIT_LIMIT_RESET = credit_t'(64);

  // Pair cell counts passed from weight to the auction, capped at three (three or more cells)
  localparam int unsigned PAIR_CELLS_W = 2;
  localparam int unsigned PAIR_CELLS_MAX = 3;
  typedef logic [PAIR_CELLS_W-1:0] pair_cells_t;

  // CRC-16/CCITT-FALSE over header bytes 0 to 13, byte 0 first, each byte MSB first
  function automatic logic [CRC16_W-1:0] crc16_header(input logic [HDR_FIELD_W-1:0] fields);
    logic [CRC16_W-1:0] crc;
    crc = CRC16_INIT;
    for (int unsigned byte_index = 0; byte_index < HDR_FIELD_BYTES; byte_index++) begin
      for (int bit_index = 7; bit_index >= 0; bit_index--) begin
        if (crc[CRC16_W-1] ^ fields[byte_index*8+bit_index]) begin
          crc = (crc << 1) ^ CRC16_POLY;
        end else begin
          crc = crc << 1;
        end
      end
    end
    return crc;
  endfunction

  // Header word layout: fields in bytes 0 to 13, CRC high byte in byte 14, low byte in byte 15
  function automatic logic header_crc_ok(input logic [HDR_W-1:0] header);
    logic [CRC16_W-1:0] crc;
    crc = crc16_header(header[HDR_FIELD_W-1:0]);
    return header[HDR_W-1:HDR_FIELD_W] == {crc[7:0], crc[15:8]};
  endfunction

endpackage
