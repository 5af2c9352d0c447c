// Churu-XBAR auction definitions

package chx_auction_pkg;

  import chx_pkg::*;

  // Frame and iteration counting
  localparam int unsigned SLOT_CYCLES = 1 << PHASE_W;
  localparam int unsigned FRAME_W = CTX_W + PHASE_W;
  localparam int unsigned FRAME_CYCLES = 1 << FRAME_W;
  localparam int unsigned ITER_W = $clog2(NITER);

  // Inputs served by one copy of the stage 1 prices
  localparam int unsigned S1_COPY_ROWS = 4;

  // Context k starts in frame cycle k * START_STAGGER, one slot and one cycle after context k-1
  localparam int unsigned START_STAGGER = SLOT_CYCLES + 1;

  // Arithmetic widths
  localparam int unsigned VALUE_W = PRICE_W + 1;
  localparam int unsigned KEY_W = VALUE_W + 1;
  localparam int unsigned INC_W = PRICE_W + 1;
  localparam int unsigned BID_W = PRICE_W + 2;
  localparam int unsigned CLAIM_W = 2;
  localparam int unsigned PAIR_CELLS_W = 2;

  // A capped pair count of three stands for three or more cells, so it is never fully claimed
  localparam logic [PAIR_CELLS_W-1:0] PAIR_CELLS_MANY = '1;

  typedef logic [FRAME_W-1:0] frame_t;
  typedef logic [ITER_W-1:0] iteration_t;
  typedef logic signed [VALUE_W-1:0] value_t;
  typedef logic signed [KEY_W-1:0] key_t;
  typedef logic [INC_W-1:0] increment_t;
  typedef logic [BID_W-1:0] bid_t;
  typedef logic [PRICE_W:0] price_or_none_t;
  typedef logic [CLAIM_W-1:0] claim_t;

  // A key is the value with the rotating-priority bit below it, so one signed compare ranks both
  // An unscheduled output carries this price and a zero weight, so its value -2^18 lies below
  // that of every scheduled output and no scheduled mask reaches the value logic
  localparam price_or_none_t PRICE_NONE = {1'b1, {PRICE_W{1'b0}}};

  // Best and second-best keys of one input over a range of outputs, with the best one's weight
  typedef struct packed {
    key_t    best;
    port_t   choice;
    weight_t weight;
    key_t    second;
  } top_two_t;

  // Stage control of one cycle
  typedef struct packed {
    ctx_t context_id;
    logic first;
    logic last;
  } stage_ctl_t;

  typedef struct packed {
    stage_ctl_t stage;
    logic [NCONTEXTS-1:0] latch;
  } frame_ctl_t;

  typedef logic [NCONTEXTS-1:0] ctx_onehot_t;

  // One-hot form of a context
  function automatic ctx_onehot_t context_onehot(input ctx_t context_id);
    return ctx_onehot_t'(1) << context_id;
  endfunction

  // One-hot context of the next cycle; each stage moves to the next context every cycle
  function automatic ctx_onehot_t context_advance(input ctx_onehot_t current);
    return {current[NCONTEXTS-2:0], current[NCONTEXTS-1]};
  endfunction

  // Control of the cycle with a given frame position
  function automatic frame_ctl_t frame_control(input frame_t frame);
    frame_ctl_t control;
    iteration_t iteration;
    control.stage.context_id = ctx_t'(frame[PHASE_W-1:0]);
    // The context's start has the phase of this cycle, so the iteration is a slot difference
    iteration = iteration_t'(frame[FRAME_W-1:PHASE_W]
        - ctx_t'((control.stage.context_id * START_STAGGER) >> PHASE_W));
    control.stage.first = iteration == '0;
    control.stage.last = iteration == iteration_t'(NITER - 1);
    for (int unsigned context_index = 0; context_index < NCONTEXTS; context_index++) begin
      control.latch[context_index] = frame == frame_t'(context_index * START_STAGGER - 1);
    end
    return control;
  endfunction

endpackage
