module trg_slip_quad
  import trg_pkg::*;
  import trg_slip_pkg::*;
#(
    parameter  int GROUP = 16,
    parameter  int POS_W = 4,
    localparam int BIN_W = $clog2(GROUP + 1)
) (
    input  logic                        clk,
    input  logic                        has_pilot,
    input  logic [POS_W-1:0]            pilot_pos,
    input  logic [GROUP-1:0][IDX_W-1:0] idx,
    input  logic [REF_W-1:0]            first_here,
    input  logic [REF_W-1:0]            second_here,
    input  logic [REF_W-1:0]            first_next,
    input  logic [REF_W-1:0]            second_next,
    input  logic                        none_here,
    input  logic                        none_next,
    input  logic                        blind,
    input  logic                        joint,
    input  logic                        opening,
    input  logic                        open_here,
    input  logic                        open_past,
    input  logic                        early,
    input  logic                        rise,
    input  logic [GROUP-1:0]            after,
    input  logic [GROUP-1:0][      1:0] turn_sum,
    input  logic [GROUP-1:0][      5:0] residual_other,
    input  logic [GROUP-1:0]            aimed_other,
    output logic [GROUP-1:0][      5:0] residual,
    output logic [GROUP-1:0]            aimed,
    output logic [GROUP-1:0][      1:0] quad,
    output logic [GROUP-1:0][IDX_W-1:0] idx_out,
    output logic [      3:0][BIN_W-1:0] bins_here,
    output logic [      3:0][BIN_W-1:0] bins_past
);
  logic [GROUP-1:0]            past;
  logic [GROUP-1:0]            payload;
  logic [REF_W-1:0]            first_here_held;
  logic [REF_W-1:0]            second_here_held;
  logic [REF_W-1:0]            first_next_held;
  logic [REF_W-1:0]            second_next_held;
  logic                        none_here_held;
  logic                        none_next_held;
  logic [GROUP-1:0][IDX_W-1:0] idx_held;
  logic [GROUP-1:0][      1:0] near_early;
  logic [GROUP-1:0][      1:0] near_late;
  logic [GROUP-1:0][REF_W-1:0] ref_early;
  logic [GROUP-1:0][REF_W-1:0] ref_late;
  logic [GROUP-1:0]            far;
  logic [GROUP-1:0]            payload_held;
  logic [GROUP-1:0]            none;
  logic [GROUP-1:0]            past_held;
  logic [GROUP-1:0]            late;
  logic [GROUP-1:0][      1:0] offset;
  logic [GROUP-1:0][      1:0] quad_next;
  logic [GROUP-1:0][      6:0] moved;
  logic [GROUP-1:0]            turn;
  logic [GROUP-1:0][IDX_W-1:0] idx_next;

  // lanes past the group's pilot belong to the next pilot
  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      past[lane] = has_pilot & (POS_W'(lane) > pilot_pos);
      payload[lane] = ~(has_pilot & (POS_W'(lane) == pilot_pos));
    end
  end

  // The references are registered and their nearest quadrants taken one clock later, because
  // the decisions and the nearest quadrants do not fit one clock at LANES = 256.
  always_ff @(posedge clk) begin
    first_here_held  <= first_here;
    second_here_held <= second_here;
    first_next_held  <= first_next;
    second_next_held <= second_next;
    none_here_held   <= none_here;
    none_next_held   <= none_next;
    idx_held         <= idx;
    past_held        <= past;
    payload_held     <= payload;
  end

  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      ref_early[lane] = past_held[lane] ? first_next_held : first_here_held;
      ref_late[lane] = past_held[lane] ? second_next_held : second_here_held;
      near_early[lane] = nearest(ref_early[lane], idx_held[lane]);
      near_late[lane] = nearest(ref_late[lane], idx_held[lane]);
      none[lane] = past_held[lane] ? none_next_held : none_here_held;
    end
  end

  // A lane is at or after the largest step of its segment when it is so within the word, and
  // the parts of the segment in other words hold no step that comes first: an equal or larger
  // one before the word, or a larger one after it.
  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      if (past_held[lane]) late[lane] = after[lane] & ~(open_past & rise);
      else late[lane] = (after[lane] | (opening & early)) & ~(open_here & rise);
    end
  end

  // the residuals go to the other polarization, so they leave a block of their own
  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      residual[lane] =
          residual_of(late[lane] ? ref_late[lane][4:0] : ref_early[lane][4:0], idx_held[lane]);
      aimed[lane] = blind & payload_held[lane] & ~none[lane];
    end
  end

  // Quadrant, and the offset from the count for the corrected symbols. A payload lane whose
  // search angle lies more than FAR_STEPS from the reference moves seven eighths of the way to
  // it, which leaves its offset on the nearest quadrant. Under joint references a fixed phase
  // between the polarizations moves their residuals apart by equal amounts, so a lane whose
  // polarizations agree in sum and difference keeps its search angle.
  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      logic signed [5:0] own;
      logic signed [5:0] other;
      offset[lane] = none[lane] ? 2'd0 : (late[lane] ? near_late[lane] : near_early[lane]) -
          turn_sum[lane];
      own = $signed(residual[lane]);
      other = $signed(residual_other[lane]);
      far[lane] = outside(7'(own), 7'(FAR_STEPS)) &
          (~(joint & aimed_other[lane]) | outside(7'(own) + 7'(other), 7'(PAIR_STEPS)) |
           outside(7'(own) - 7'(other), 7'(PAIR_STEPS)));
      turn[lane] = aimed[lane] & far[lane];
      moved[lane] = toward(idx_held[lane], own);
      quad_next[lane] = (blind ? turn_sum[lane] + offset[lane] : 2'd0) +
          (turn[lane] ? moved[lane][6:5] : 2'd0);
      idx_next[lane] = turn[lane] ? moved[lane][4:0] : idx_held[lane];
    end
  end

  // offsets are registered before they are binned, because the late test and the bins do not
  // fit one clock at LANES = 256
  logic [GROUP-1:0][1:0] offset_bin;
  logic [GROUP-1:0]      past_bin;

  always_ff @(posedge clk) begin
    quad       <= quad_next;
    idx_out    <= idx_next;
    offset_bin <= offset;
    past_bin   <= past_held;
  end

  // bins of the offsets, one clock after the quadrants
  always_comb begin
    for (int value = 0; value < 4; value++) begin
      logic [GROUP-1:0][BIN_W-1:0] node_here;
      logic [GROUP-1:0][BIN_W-1:0] node_past;
      for (int lane = 0; lane < GROUP; lane++) begin
        node_here[lane] = BIN_W'(offset_bin[lane] == 2'(value) && !past_bin[lane]);
        node_past[lane] = BIN_W'(offset_bin[lane] == 2'(value) && past_bin[lane]);
      end
      for (int span = 1; span < GROUP; span *= 2) begin
        for (int lane = 0; lane + span < GROUP; lane += 2 * span) begin
          node_here[lane] = node_here[lane] + node_here[lane+span];
          node_past[lane] = node_past[lane] + node_past[lane+span];
        end
      end
      bins_here[value] = node_here[0];
      bins_past[value] = node_past[0];
    end
  end
endmodule
