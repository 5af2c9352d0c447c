// Multicast queue state of one input and class

module chx_mc_track_queue
  import chx_pkg::*;
  import chx_mc_track_pkg::*;
#(
    parameter int unsigned NPORTS  = 8,
    parameter int unsigned COUNT_W = $clog2(NPORTS + 1)
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        age_tick,
    input  logic                                        input_scheduled,
    input  logic       [       NPORTS-1:0]              outputs_scheduled,
    input  logic       [       NPORTS-1:0]              outputs_leaving,
    input  logic                                        input_leaving,
    input  logic                                        down_entry,
    input  logic                                        report_valid,
    input  mc_seq_t                                     report_seq,
    input  mc_group_t                                   report_group,
    input  logic                                        grant_valid,
    input  mc_window_t                                  grant_window,
    input  mc_seq_t                                     grant_seq,
    input  logic       [       NPORTS-1:0]              grant_outputs,
    input  logic                                        activate_valid,
    input  mc_window_t                                  activate_window,
    input  logic       [       NPORTS-1:0]              activate_fanout,
    output logic                                        candidate_valid,
    output mc_window_t                                  candidate_window,
    output mc_group_t                                   candidate_group,
    output mc_seq_t                                     released,
    output logic       [       NPORTS-1:0]              grantable,
    output mc_window_t [       NPORTS-1:0]              grantable_window,
    output mc_cell_t   [    MC_WINDOW-1:0]              cells,
    output logic                                        conflict,
    output logic                                        past_range,
    output logic       [MC_LOST_TERMS-1:0][COUNT_W-1:0] lost_counts
);

  typedef logic [NPORTS-1:0] port_mask_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [MC_WINDOW_W:0] window_count_t;

  localparam age_t AGE_MAX = '1;

  function automatic count_t popcount(input port_mask_t bits);
    count_t sum[NPORTS];
    for (int unsigned index = 0; index < NPORTS; index++) begin
      sum[index] = count_t'(bits[index]);
    end
    for (int unsigned width = NPORTS; width > 1; width = width / 2) begin
      for (int unsigned index = 0; index < width / 2; index++) begin
        sum[index] = sum[2*index] + sum[2*index+1];
      end
    end
    return sum[0];
  endfunction

  // Queue state
  mc_seq_t base_q;
  logic [MC_KNOWN-1:0] known_valid_q;
  mc_group_t [MC_KNOWN-1:0] known_group_q;
  logic [MC_WINDOW-1:0] active_q;
  logic [MC_WINDOW-1:0] spent_q;
  port_mask_t [MC_WINDOW-1:0] residue_q;
  age_t [MC_WINDOW-1:0] age_q;

  mc_seq_t base_next;
  logic [MC_KNOWN-1:0] known_valid_next;
  logic [MC_WINDOW-1:0] active_next;
  logic [MC_WINDOW-1:0] spent_next;
  port_mask_t [MC_WINDOW-1:0] residue_next;
  age_t [MC_WINDOW-1:0] age_next;

  // Window entries by position from the base
  mc_window_t base_window;
  mc_window_t [MC_WINDOW-1:0] position_window;
  mc_window_t [MC_WINDOW-1:0] entry_position;
  mc_seq_t [MC_WINDOW-1:0] entry_seq;
  window_count_t active_count;

  always_comb begin
    base_window  = base_q[MC_WINDOW_W-1:0];
    active_count = '0;
    for (int unsigned position = 0; position < MC_WINDOW; position++) begin
      position_window[position] = base_window + mc_window_t'(position);
      active_count = active_count + window_count_t'(active_q[position]);
    end
    for (int unsigned entry = 0; entry < MC_WINDOW; entry++) begin
      entry_position[entry] = mc_window_t'(entry) - base_window;
      entry_seq[entry] = base_q + mc_seq_t'(entry_position[entry]);
    end
  end

  // Activation candidate, the first inactive cell of the window
  mc_known_t candidate_index;

  always_comb begin
    candidate_index  = base_q[MC_KNOWN_W-1:0] + mc_known_t'(active_count);
    candidate_valid  = active_count != window_count_t'(MC_WINDOW) && known_valid_q[candidate_index];
    candidate_window = candidate_index[MC_WINDOW_W-1:0];
    candidate_group  = known_group_q[candidate_index];
  end

  // Learning
  mc_seq_t report_offset;
  mc_known_t report_index;
  logic report_in_range;
  logic report_past_range;
  logic report_known;
  logic learn_write;
  logic conflict_next;

  always_comb begin
    report_offset = report_seq - base_q;
    report_index = report_seq[MC_KNOWN_W-1:0];
    report_in_range = report_offset < mc_seq_t'(MC_KNOWN);
    report_past_range = !report_in_range && report_offset < mc_seq_t'(MC_KNOWN + MC_PAST_RANGE);
    report_known = known_valid_q[report_index];
    learn_write = report_valid && report_in_range && !report_known;
    conflict_next = report_valid && report_in_range && report_known &&
        known_group_q[report_index] != report_group;
  end

  // Grant and activation per entry
  logic [MC_WINDOW-1:0] grant_hit;
  logic [MC_WINDOW-1:0] activate_hit;

  always_comb begin
    for (int unsigned entry = 0; entry < MC_WINDOW; entry++) begin
      grant_hit[entry] = grant_valid && grant_window == mc_window_t'(entry) && active_q[entry] &&
          entry_seq[entry] == grant_seq;
      activate_hit[entry] = activate_valid && activate_window == mc_window_t'(entry);
    end
  end

  // Release of the oldest cell, or the pass of an input fence. A cell is spent once a copy of it has
  // been granted or counted as lost, this cycle's output fence included, and the pass goes past the
  // youngest spent cell, so that no copy of a cell that stays with the card was ever counted.
  logic [MC_WINDOW-1:0] residue_empty;
  logic [MC_WINDOW-1:0] fenced_now;
  logic [MC_WINDOW-1:0] spent;
  logic [MC_WINDOW-1:0] spent_or_younger;
  logic [MC_WINDOW-1:0] pass_position;
  logic [MC_WINDOW-1:0] passed;
  logic release_oldest;
  window_count_t advance;

  always_comb begin
    for (int unsigned entry = 0; entry < MC_WINDOW; entry++) begin
      residue_empty[entry] = residue_q[entry] == '0;
      fenced_now[entry] = (residue_q[entry] & outputs_leaving) != '0;
      spent[entry] = active_q[entry] && (spent_q[entry] || fenced_now[entry]);
    end
    release_oldest = active_q[base_window] && residue_empty[base_window];

    spent_or_younger[MC_WINDOW-1] = spent[position_window[MC_WINDOW-1]];
    for (int position = MC_WINDOW - 2; position >= 0; position--) begin
      spent_or_younger[position] = spent_or_younger[position+1] || spent[position_window[position]];
    end
    for (int unsigned position = 0; position < MC_WINDOW; position++) begin
      pass_position[position] = active_q[position_window[position]] &&
          (spent_or_younger[position] || (position == 0 && release_oldest));
    end

    advance = '0;
    passed  = '0;
    if (input_leaving) begin
      for (int unsigned position = 0; position < MC_WINDOW; position++) begin
        advance = advance + window_count_t'(pass_position[position]);
        passed[position_window[position]] = pass_position[position];
      end
    end else if (release_oldest) begin
      advance = window_count_t'(1);
      passed[base_window] = 1'b1;
    end
  end

  // Next window state
  always_comb begin
    for (int unsigned entry = 0; entry < MC_WINDOW; entry++) begin
      residue_next[entry] = residue_q[entry] & ~outputs_leaving &
          ~(grant_hit[entry] ? grant_outputs : '0);
      active_next[entry] = active_q[entry];
      spent_next[entry] = spent_q[entry] || grant_hit[entry] || fenced_now[entry];
      age_next[entry] = age_q[entry];
      if (age_tick && active_q[entry] && age_q[entry] != AGE_MAX) begin
        age_next[entry] = age_q[entry] + 1'b1;
      end
      if (passed[entry] || down_entry) begin
        active_next[entry] = 1'b0;
        spent_next[entry] = 1'b0;
        residue_next[entry] = '0;
        age_next[entry] = '0;
      end
      if (activate_hit[entry]) begin
        active_next[entry] = 1'b1;
        spent_next[entry] = (activate_fanout & ~outputs_scheduled) != '0;
        residue_next[entry] = activate_fanout & outputs_scheduled;
        age_next[entry] = '0;
      end
    end
  end

  // Next base and known range. A DOWN entry forgets every known cell, and a release clears the
  // entry that the cell 64 places on will take.
  always_comb begin
    base_next = base_q + mc_seq_t'(advance);
    known_valid_next = known_valid_q;
    if (release_oldest) begin
      known_valid_next[base_q[MC_KNOWN_W-1:0]] = 1'b0;
    end
    if (learn_write) begin
      known_valid_next[report_index] = 1'b1;
    end
    if (down_entry) begin
      known_valid_next = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q <= '0;
    end else if (advance != '0) begin
      base_q <= base_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_valid_q <= '0;
    end else if (release_oldest || learn_write || down_entry) begin
      known_valid_q <= known_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (learn_write) begin
      known_group_q[report_index] <= report_group;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
      spent_q <= '0;
      residue_q <= '0;
      age_q <= '0;
    end else begin
      active_q <= active_next;
      spent_q <= spent_next;
      residue_q <= residue_next;
      age_q <= age_next;
    end
  end

  // Copies lost to the fence: an input fence loses the whole residue of a passed cell, an output
  // fence the leaving outputs of every residue, and an activation the outputs not scheduled. Both
  // counts of an entry are formed at once and the pass picks one, because the pass decision is too
  // late in the cycle to select the mask ahead of the adder tree.
  count_t [MC_WINDOW-1:0] residue_count;
  count_t [MC_WINDOW-1:0] leaving_count;
  count_t activation_count;
  logic [MC_LOST_TERMS-1:0][COUNT_W-1:0] lost_counts_q;

  always_comb begin
    for (int unsigned entry = 0; entry < MC_WINDOW; entry++) begin
      residue_count[entry] = popcount(residue_q[entry]);
      leaving_count[entry] = popcount(residue_q[entry] & outputs_leaving);
    end
    activation_count = popcount(activate_fanout & ~outputs_scheduled);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_counts_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < MC_WINDOW; entry++) begin
        lost_counts_q[entry] <= input_leaving && passed[entry] ? residue_count[entry] :
            leaving_count[entry];
      end
      lost_counts_q[MC_WINDOW] <= activate_valid ? activation_count : '0;
    end
  end

  assign lost_counts = lost_counts_q;

  // Report errors
  logic conflict_q;
  logic past_range_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conflict_q   <= 1'b0;
      past_range_q <= 1'b0;
    end else begin
      conflict_q   <= conflict_next;
      past_range_q <= report_valid && report_past_range;
    end
  end

  assign conflict   = conflict_q;
  assign past_range = past_range_q;
  assign released   = base_q;

  // Grantable copies: the oldest cell holding each output in its residue
  port_mask_t grantable_next;
  mc_window_t [NPORTS-1:0] grantable_window_next;
  mc_cell_t [MC_WINDOW-1:0] cells_next;
  port_mask_t grantable_q;
  mc_window_t [NPORTS-1:0] grantable_window_q;
  mc_cell_t [MC_WINDOW-1:0] cells_q;

  always_comb begin
    for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
      grantable_next[output_port] = 1'b0;
      grantable_window_next[output_port] = '0;
      for (int position = MC_WINDOW - 1; position >= 0; position--) begin
        if (residue_q[position_window[position]][output_port]) begin
          grantable_next[output_port] = input_scheduled && outputs_scheduled[output_port];
          grantable_window_next[output_port] = position_window[position];
        end
      end
    end
    for (int unsigned entry = 0; entry < MC_WINDOW; entry++) begin
      cells_next[entry].active = active_q[entry];
      cells_next[entry].seq = entry_seq[entry];
      cells_next[entry].age = age_q[entry];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grantable_q <= '0;
      grantable_window_q <= '0;
      for (int unsigned entry = 0; entry < MC_WINDOW; entry++) begin
        cells_q[entry] <= '{active: 1'b0, seq: mc_seq_t'(entry), age: '0};
      end
    end else begin
      grantable_q <= grantable_next;
      grantable_window_q <= grantable_window_next;
      cells_q <= cells_next;
    end
  end

  assign grantable = grantable_q;
  assign grantable_window = grantable_window_q;
  assign cells = cells_q;

endmodule
