module btm_servo_alu #(
    parameter int unsigned OperandW = 96,
    parameter int unsigned MultiplierW = 16,
    parameter int unsigned CountW = 5
) (
    input  logic                   clk,
    input  logic                   rst_ni,
    input  logic                   start_i,
    input  logic                   multiply_i,
    input  logic [   OperandW-1:0] x_i,
    input  logic [   OperandW-1:0] y_i,
    input  logic                   carry_i,
    input  logic [MultiplierW-1:0] multiplier_i,
    input  logic [     CountW-1:0] count_i,
    output logic                   done_o,
    output logic [   OperandW-1:0] result_o
);

  localparam int unsigned LimbW = 32;
  localparam int unsigned Limbs = OperandW / LimbW;
  localparam int unsigned LimbIndexW = 2;
  localparam logic [LimbIndexW-1:0] LastLimb = LimbIndexW'(Limbs - 1);

  typedef enum logic [1:0] {
    AluIdle    = 2'd0,
    AluPartial = 2'd1,
    AluLimb    = 2'd2
  } alu_state_e;

  alu_state_e state_q;
  logic multiply_q;
  logic [LimbIndexW-1:0] limb_q;
  logic carry_q;
  logic [OperandW-1:0] addend_a_q;
  logic [OperandW-1:0] addend_b_q;
  logic [OperandW-1:0] result_q;
  logic [OperandW-1:0] multiplicand_q;
  logic [MultiplierW-1:0] multiplier_q;
  logic [CountW-1:0] count_q;
  logic done_q;

  logic [LimbW:0] limb_sum;
  logic limb_last;
  logic partial_more;

  assign limb_sum = {1'b0, addend_a_q[LimbW-1:0]} + {1'b0, addend_b_q[LimbW-1:0]} +
      {{LimbW{1'b0}}, carry_q};
  assign limb_last = (limb_q == LastLimb);
  assign partial_more = multiply_q && (count_q != '0);

  // sequence
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= AluIdle;
      multiply_q <= 1'b0;
      limb_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        AluIdle: begin
          if (start_i) begin
            multiply_q <= multiply_i;
            limb_q <= '0;
            state_q <= multiply_i ? AluPartial : AluLimb;
          end
        end
        AluPartial: begin
          limb_q  <= '0;
          state_q <= AluLimb;
        end
        AluLimb: begin
          limb_q <= limb_q + 1'b1;
          if (limb_last) begin
            if (partial_more) begin
              state_q <= AluPartial;
            end else begin
              state_q <= AluIdle;
              done_q  <= 1'b1;
            end
          end
        end
        default: state_q <= AluIdle;
      endcase
    end
  end

  // operands
  // A multiply adds one shifted multiplicand per multiplier bit, each add taking one limb per cycle.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      addend_a_q <= '0;
      addend_b_q <= '0;
      carry_q <= 1'b0;
    end else if ((state_q == AluIdle) && start_i && !multiply_i) begin
      addend_a_q <= x_i;
      addend_b_q <= y_i;
      carry_q <= carry_i;
    end else if (state_q == AluPartial) begin
      addend_a_q <= result_q;
      addend_b_q <= multiplier_q[0] ? multiplicand_q : '0;
      carry_q <= 1'b0;
    end else if (state_q == AluLimb) begin
      addend_a_q <= addend_a_q >> LimbW;
      addend_b_q <= addend_b_q >> LimbW;
      carry_q <= limb_sum[LimbW];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      multiplicand_q <= '0;
      multiplier_q <= '0;
      count_q <= '0;
    end else if ((state_q == AluIdle) && start_i && multiply_i) begin
      multiplicand_q <= x_i;
      multiplier_q <= multiplier_i;
      count_q <= count_i;
    end else if (state_q == AluPartial) begin
      multiplicand_q <= multiplicand_q << 1;
      multiplier_q <= multiplier_q >> 1;
      count_q <= count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else if ((state_q == AluIdle) && start_i && multiply_i) begin
      result_q <= '0;
    end else if (state_q == AluLimb) begin
      result_q <= {limb_sum[LimbW-1:0], result_q[OperandW-1:LimbW]};
    end
  end

  assign done_o   = done_q;
  assign result_o = result_q;

endmodule
