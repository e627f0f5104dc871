// Four-tap, sixteen-phase fractional-delay interpolator.
//
// The first stage multiplies every tap by the low and high bytes of its
// coefficient, the second adds the eight partial products with the rounding
// constant and keeps four fraction bits below the sample LSB.
module ubf_interpolator
  import ubf_pkg::*;
#(
    localparam int unsigned OutW = SAMPLE_W + 5
) (
    input  logic                                    clk,
    input  logic        [        3:0][SAMPLE_W-1:0] taps_i,
    input  logic        [PHASE_W-1:0]               phase_i,
    output logic signed [   OutW-1:0]               sample_o
);

  localparam int unsigned Taps = 4;
  localparam int unsigned CoefW = 16;
  localparam int unsigned CoefFrac = 14;
  localparam int unsigned OutFrac = 4;
  localparam int unsigned Shift = CoefFrac - OutFrac;
  localparam int unsigned ByteW = 8;
  localparam int unsigned PartialW = SAMPLE_W + ByteW + 1;
  localparam int unsigned SumW = SAMPLE_W + CoefW + 2;

  logic signed [CoefW-1:0] coef[Taps];

  ubf_interp_coef u_coef (
      .phase_i(phase_i),
      .coef_o (coef)
  );

  // Partial products
  logic signed [PartialW-1:0] low_q [Taps];
  logic signed [PartialW-1:0] high_q[Taps];

  always_ff @(posedge clk) begin
    for (int tap = 0; tap < Taps; tap++) begin
      low_q[tap] <= PartialW'($signed(
          taps_i[tap]
      )) * PartialW'($signed(
          {1'b0, coef[tap][ByteW-1:0]}
      ));
      high_q[tap] <= PartialW'($signed(taps_i[tap])) * PartialW'($signed(coef[tap][CoefW-1:ByteW]));
    end
  end

  // Sum and round half up
  logic signed [SumW-1:0] sum;

  always_comb begin
    sum = SumW'(1) <<< (Shift - 1);
    for (int tap = 0; tap < Taps; tap++) begin
      sum += (SumW'(high_q[tap]) <<< ByteW) + SumW'(low_q[tap]);
    end
  end

  always_ff @(posedge clk) begin
    sample_o <= sum[Shift+:OutW];
  end

endmodule
