// Multicast tracker types

package chx_mc_track_pkg;
  import chx_pkg::*;

  typedef logic [MC_WINDOW_W-1:0] mc_window_t;
  typedef logic [MC_KNOWN_W-1:0] mc_known_t;

  // Offsets from the base: the known range, then the range refused as past it; the rest is stale
  localparam int unsigned MC_PAST_RANGE = 64;

  // Terms of an input's lost-copy count: every window entry of both classes and one activation
  localparam int unsigned MC_LOST_TERMS = MC_WINDOW + 1;

  // MC grant of one input, from commit
  typedef struct packed {
    logic       valid;
    class_t     cls;
    mc_window_t window;
    mc_seq_t    seq;
  } mc_grant_t;

  // Window entry as weight and commit see it
  typedef struct packed {
    logic    active;
    mc_seq_t seq;
    age_t    age;
  } mc_cell_t;

  // Activation request of one input, chosen two cycles ahead
  typedef struct packed {
    logic       valid;
    class_t     cls;
    mc_window_t window;
  } mc_request_t;

endpackage
