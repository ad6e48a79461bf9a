// Carrier NCO with a quarter-wave sine and cosine lookup.
module apd_frontend_nco
  import apd_pkg::*;
  import apd_frontend_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic        [NcoPhaseWidth-1:0] hostif_nco_if_word,
    input  logic signed [ DopplerWidth-1:0] carrier_nco_doppler,
    output lo_t                             nco_mixer_lo_q1
);

  logic [NcoPhaseWidth-1:0] increment_q0;
  logic [NcoPhaseWidth-1:0] phase_q0;

  logic [TablePhaseWidth-1:0] sine_index;
  logic [TablePhaseWidth-1:0] cosine_index;
  logic [TableAddrWidth-1:0] sine_address;
  logic [TableAddrWidth-1:0] cosine_address;
  logic [TableMagWidth-1:0] sine_magnitude;
  logic [TableMagWidth-1:0] cosine_magnitude;
  logic signed [LoWidth-1:0] minus_sine;
  logic signed [LoWidth-1:0] cosine;

  // PHASE ACCUMULATOR
  // The phase is never loaded, so a new increment only bends the phase.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      increment_q0 <= '0;
      phase_q0     <= '0;
    end else begin
      increment_q0 <= hostif_nco_if_word + NcoPhaseWidth'(carrier_nco_doppler);
      phase_q0     <= phase_q0 + increment_q0;
    end
  end

  // QUADRANT MAPPING
  assign sine_index   = phase_q0[NcoPhaseWidth-1-:TablePhaseWidth];
  assign cosine_index = sine_index + TablePhaseWidth'(1 << TableAddrWidth);

  always_comb begin
    sine_address   = sine_index[TableAddrWidth-1:0];
    cosine_address = cosine_index[TableAddrWidth-1:0];
    if (sine_index[TableAddrWidth]) sine_address = ~sine_address;
    if (cosine_index[TableAddrWidth]) cosine_address = ~cosine_address;
  end

  // TABLES
  apd_frontend_sine_rom u_sine_rom (
      .address  (sine_address),
      .magnitude(sine_magnitude)
  );

  apd_frontend_sine_rom u_cosine_rom (
      .address  (cosine_address),
      .magnitude(cosine_magnitude)
  );

  // SIGNS
  always_comb begin
    minus_sine = -$signed({1'b0, sine_magnitude});
    cosine = $signed({1'b0, cosine_magnitude});
    if (sine_index[TablePhaseWidth-1]) minus_sine = $signed({1'b0, sine_magnitude});
    if (cosine_index[TablePhaseWidth-1]) cosine = -$signed({1'b0, cosine_magnitude});
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_mixer_lo_q1 <= '0;
    end else begin
      nco_mixer_lo_q1.cosine <= cosine;
      nco_mixer_lo_q1.minus_sine <= minus_sine;
    end
  end

endmodule
