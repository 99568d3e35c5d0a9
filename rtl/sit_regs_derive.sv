// ============================================================================
// sit_regs_derive.sv : Serial sigma, LLR multiplier and clip radius
// ============================================================================

module sit_regs_derive
  import sit_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                start_i,
    input  logic                used_i,
    input  logic [SIGMA2_W-1:0] sigma2_i,
    input  logic [ SCALE_W-1:0] scale_i,
    input  logic [  CLIP_W-1:0] clip_i,
    output logic [ SIGMA_W-1:0] sigma_o,
    output logic [  MULT_W-1:0] llr_mult_o,
    output logic [   PED_W-1:0] clip_metric_o,
    output logic                busy_o,
    output logic                done_o
);

  // ==========================================================================
  // Operand formats
  // ==========================================================================

  // scale * 2^20 and clip * 2^32 both fit a 40-bit dividend
  localparam int unsigned DIVIDEND_W = 40;
  localparam int unsigned DIVISOR_W = MULT_W;
  localparam int unsigned RADICAND_W = 36;
  localparam int unsigned ROOT_W = RADICAND_W / 2;
  localparam int unsigned MULT_SHIFT = SIGMA2_FRAC + MULT_FRAC - SCALE_FRAC;
  localparam int unsigned CLIP_SHIFT = PED_FRAC + MULT_FRAC;
  localparam int unsigned STEPS = DIVIDEND_W;
  localparam int unsigned ROOT_STEPS = ROOT_W;
  localparam int unsigned STEP_W = $clog2(STEPS);

  localparam logic [MULT_W-1:0] MULT_MAX = '1;

  typedef enum logic [2:0] {
    DERIVE_IDLE       = 3'd0,
    DERIVE_MULT       = 3'd1,
    DERIVE_MULT_ROUND = 3'd2,
    DERIVE_CLIP       = 3'd3,
    DERIVE_CLIP_ROUND = 3'd4
  } derive_state_e;

  derive_state_e                  state;
  logic          [    STEP_W-1:0] step;
  logic                           used;
  logic          [    CLIP_W-1:0] clip;
  logic          [ DIVISOR_W-1:0] divisor;

  logic                           div_load;
  logic                           div_step;
  logic          [DIVIDEND_W-1:0] div_dividend;
  logic          [DIVIDEND_W-1:0] quotient;
  logic          [ DIVISOR_W-1:0] remainder;

  logic                           root_step;
  logic          [    ROOT_W-1:0] root;
  logic          [      ROOT_W:0] root_remainder;

  logic          [   SIGMA_W-1:0] sigma_next;
  logic          [    MULT_W-1:0] mult_next;
  logic          [     PED_W-1:0] clip_next;
  logic          [  DIVIDEND_W:0] quotient_up;
  logic                           mult_round_up;
  logic                           mult_overflow;

  // ==========================================================================
  // Sequence
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state   <= DERIVE_IDLE;
      step    <= '0;
      used    <= 1'b0;
      clip    <= '0;
      divisor <= '0;
    end else begin
      case (state)
        DERIVE_IDLE: begin
          if (start_i) begin
            state   <= DERIVE_MULT;
            step    <= '0;
            used    <= used_i;
            clip    <= clip_i;
            divisor <= DIVISOR_W'(sigma2_i);
          end
        end
        DERIVE_MULT: begin
          if (step == STEP_W'(STEPS - 1)) begin
            state <= DERIVE_MULT_ROUND;
            step  <= '0;
          end else begin
            step <= step + 1'b1;
          end
        end
        DERIVE_MULT_ROUND: begin
          state   <= DERIVE_CLIP;
          divisor <= mult_next;
        end
        DERIVE_CLIP: begin
          if (step == STEP_W'(STEPS - 1)) begin
            state <= DERIVE_CLIP_ROUND;
            step  <= '0;
          end else begin
            step <= step + 1'b1;
          end
        end
        default: begin
          state <= DERIVE_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Divider and square root
  // ==========================================================================

  assign div_load = (state == DERIVE_IDLE && start_i) || (state == DERIVE_MULT_ROUND);
  assign div_step = (state == DERIVE_MULT) || (state == DERIVE_CLIP);
  assign div_dividend = (state == DERIVE_IDLE) ? DIVIDEND_W'(scale_i) << MULT_SHIFT
                                               : DIVIDEND_W'(clip) << CLIP_SHIFT;

  sit_regs_div #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (DIVISOR_W)
  ) u_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .load_i     (div_load),
      .step_i     (div_step),
      .dividend_i (div_dividend),
      .divisor_i  (divisor),
      .quotient_o (quotient),
      .remainder_o(remainder)
  );

  assign root_step = (state == DERIVE_MULT) && (step < STEP_W'(ROOT_STEPS));

  sit_regs_sqrt #(
      .RADICAND_W(RADICAND_W)
  ) u_sqrt (
      .clk        (clk),
      .rst_n      (rst_n),
      .load_i     (state == DERIVE_IDLE && start_i),
      .step_i     (root_step),
      .radicand_i (RADICAND_W'(sigma2_i) << SIGMA2_FRAC),
      .root_o     (root),
      .remainder_o(root_remainder)
  );

  // ==========================================================================
  // Rounding
  // ==========================================================================

  // Nearest for the root and the multiplier, up for the clip radius
  assign sigma_next = SIGMA_W'(root) + SIGMA_W'(root_remainder > (ROOT_W + 1)'(root));
  assign quotient_up = {1'b0, quotient} + 1'b1;
  assign mult_round_up = ({1'b0, remainder} << 1) >= {1'b0, divisor};
  assign mult_overflow = (|quotient[DIVIDEND_W-1:MULT_W]) || (mult_round_up && quotient_up[MULT_W]);

  // A zero divisor leaves an all-ones quotient, which saturates both results
  always_comb begin
    if (mult_overflow) begin
      mult_next = MULT_MAX;
    end else if (mult_round_up) begin
      mult_next = quotient_up[MULT_W-1:0];
    end else begin
      mult_next = quotient[MULT_W-1:0];
    end
  end

  always_comb begin
    if (|quotient_up[DIVIDEND_W:PED_W]) begin
      clip_next = PED_MAX;
    end else if (remainder != '0) begin
      clip_next = quotient_up[PED_W-1:0];
    end else begin
      clip_next = quotient[PED_W-1:0];
    end
  end

  // ==========================================================================
  // Results, zero for an unused stream
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sigma_o       <= '0;
      llr_mult_o    <= '0;
      clip_metric_o <= '0;
    end else begin
      if (state == DERIVE_MULT_ROUND) begin
        sigma_o    <= used ? sigma_next : '0;
        llr_mult_o <= used ? mult_next : '0;
      end
      if (state == DERIVE_CLIP_ROUND) begin
        clip_metric_o <= used ? clip_next : '0;
      end
    end
  end

  assign busy_o = (state != DERIVE_IDLE);
  assign done_o = (state == DERIVE_CLIP_ROUND);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> state == DERIVE_IDLE);
  a_step_range :
  assert property (@(posedge clk) disable iff (!rst_n) step < STEP_W'(STEPS));
  a_done_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) done_o |=> !done_o);

  a_fixed_length :
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> ##(2*STEPS+2) done_o);

  localparam int unsigned CHECK_W = PED_W + DIVISOR_W;

  // The radius times the multiplier reaches the clip, one less falls short
  a_clip_rounded_up :
  assert property (@(posedge clk) disable iff (!rst_n)
                   done_o && used && (clip != '0) && (divisor != '0) |->
                   (CHECK_W'(clip_next) * CHECK_W'(divisor) >= (CHECK_W'(clip) << CLIP_SHIFT)) &&
                   (CHECK_W'(clip_next - 1'b1) * CHECK_W'(divisor) < (CHECK_W'(clip) << CLIP_SHIFT)));
`endif

endmodule
