// ============================================================================
// svk_burst_arctangent.sv : vectoring arctangent pipeline, 18 steps
// ============================================================================

module svk_burst_arctangent
  import svk_burst_pkg::*;
  import svk_burst_estimator_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 vector_valid_a0,
    input  svk_burst_vector_t    vector_a0,
    output svk_burst_angle_t     angle_a19,
    output svk_burst_magnitude_t magnitude_a19
);

  localparam int unsigned STEPS = ARCTAN_STEPS;

  typedef logic signed [ARCTAN_WIDTH-1:0] rail_t;

  typedef struct packed {
    logic                   zero;
    rail_t                  x;
    rail_t                  y;
    logic [ANGLE_WIDTH-1:0] angle;
  } state_t;

  // round(2^20 atan(2^-j) / (2 pi))
  function automatic logic [ANGLE_WIDTH-1:0] alpha(input int unsigned step);
    unique case (step)
      0:       return 20'd131072;
      1:       return 20'd77376;
      2:       return 20'd40884;
      3:       return 20'd20753;
      4:       return 20'd10417;
      5:       return 20'd5213;
      6:       return 20'd2607;
      7:       return 20'd1304;
      8:       return 20'd652;
      9:       return 20'd326;
      10:      return 20'd163;
      11:      return 20'd81;
      12:      return 20'd41;
      13:      return 20'd20;
      14:      return 20'd10;
      15:      return 20'd5;
      16:      return 20'd3;
      default: return 20'd1;
    endcase
  endfunction

  function automatic state_t rotate(input state_t state, input int unsigned step);
    state_t next;
    next = state;
    if (!state.y[ARCTAN_WIDTH-1]) begin
      next.x     = state.x + (state.y >>> step);
      next.y     = state.y - (state.x >>> step);
      next.angle = state.angle + alpha(step);
    end else begin
      next.x     = state.x - (state.y >>> step);
      next.y     = state.y + (state.x >>> step);
      next.angle = state.angle - alpha(step);
    end
    return next;
  endfunction

  // ==========================================================================
  // A0: turn into the right half plane
  // ==========================================================================
  state_t             stage       [STEPS+1];
  logic   [STEPS-1:0] stage_valid;
  rail_t              x_a0;
  rail_t              y_a0;

  assign x_a0 = rail_t'(vector_a0.i);
  assign y_a0 = rail_t'(vector_a0.q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STEPS-2:0], vector_valid_a0};
    end
  end

  always_ff @(posedge clk) begin
    if (vector_valid_a0) begin
      stage[0].zero <= (vector_a0.i == '0) && (vector_a0.q == '0);
      if (x_a0 < 0) begin
        stage[0].x     <= -x_a0;
        stage[0].y     <= -y_a0;
        stage[0].angle <= ANGLE_WIDTH'(1 << (ANGLE_WIDTH - 1));
      end else begin
        stage[0].x     <= x_a0;
        stage[0].y     <= y_a0;
        stage[0].angle <= '0;
      end
    end
  end

  // ==========================================================================
  // A1 to A18: one step a clock
  // ==========================================================================
  always_ff @(posedge clk) begin
    for (int step = 0; step < STEPS; step++) begin
      if (stage_valid[step]) begin
        stage[step+1] <= rotate(stage[step], step);
      end
    end
  end

  assign angle_a19     = stage[STEPS].zero ? '0 : svk_burst_angle_t'(stage[STEPS].angle);
  assign magnitude_a19 = stage[STEPS].zero ? '0 : svk_burst_magnitude_t'(stage[STEPS].x);

endmodule
