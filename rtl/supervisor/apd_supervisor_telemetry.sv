// Telemetry estimates of C/N0, Es/N0, Doppler and code phase for the tick snapshot.
module apd_supervisor_telemetry
  import apd_pkg::*;
  import apd_supervisor_esn0_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            carrier_telemetry_lock,
    input  logic signed [             15:0] carrier_telemetry_metric,    // C/P, Q1.15
    input  logic signed [ DopplerWidth-1:0] carrier_telemetry_doppler,   // averaged word
    input  logic        [HsymRateWidth-1:0] hostif_telemetry_hsym_rate,
    input  replica_t                        codegen_telemetry_replica,
    output telemetry_t                      telemetry_hostif_data
);

  localparam int unsigned FracBits = 12;
  localparam int unsigned LogWidth = 5 + FracBits;
  localparam int unsigned SumWidth = LogWidth + 3;
  localparam int unsigned DopplerGainWidth = 21;
  localparam int unsigned ProductWidth = DopplerWidth + DopplerGainWidth + 1;

  // log2 of the 20.833 MS/s baseband rate in Q.12, less the 2^33 of the half-symbol NCO scale
  localparam int signed RateOffset = 99584 - 33 * 4096;
  // 10 log10(2) from Q.12 log2 to Q8.8 dB, in 2^-16 units
  localparam int signed DbGain = 12330;
  // Hz per Doppler LSB (333.33 MHz / 2^32) in Q28.4, in 2^-20 units
  localparam logic [DopplerGainWidth-1:0] DopplerGain = 21'd1302083;

  localparam telemetry_t TelemetryReset = '{
      valid: 1'b0,
      cn0: 16'sh8000,
      esn0: 16'sh8000,
      doppler: '0,
      code_phase: '0
  };

  typedef enum logic [2:0] {
    TlmStart,
    TlmLogMetric,
    TlmLogRest,
    TlmLogRate,
    TlmDoppler,
    TlmScale,
    TlmOutput
  } telemetry_state_e;

  telemetry_state_e                     state_q;
  logic                                 usable_q;
  logic                                 lock_q;
  logic             [             14:0] metric_q;
  logic             [HsymRateWidth-1:0] rate_q;
  logic signed      [ DopplerWidth-1:0] doppler_q;
  logic             [     LogWidth-1:0] log_metric_q;
  logic             [     LogWidth-1:0] log_rest_q;
  logic signed      [ ProductWidth-1:0] product_q;
  logic             [              4:0] bit_q;
  logic signed      [  SumWidth+14-1:0] esn0_product_q;
  logic signed      [  SumWidth+14-1:0] cn0_product_q;
  logic signed      [     SumWidth-1:0] rate_log_q;
  logic signed      [     SumWidth-1:0] esn0_raw_q;
  logic signed      [     SumWidth-1:0] esn0_q;
  telemetry_t                           data_q;

  logic                                 log2_start;
  logic             [             31:0] log2_value;
  logic                                 log2_done;
  logic             [     LogWidth-1:0] log2_result;
  logic signed      [     SumWidth-1:0] esn0_log;
  logic signed      [     SumWidth-1:0] cn0_log;
  logic signed      [     SumWidth-1:0] index_offset;
  logic             [              5:0] correction_index;
  logic signed      [ ProductWidth-1:0] doppler_rounded;
  logic signed      [ DopplerWidth-1:0] doppler_hz;

  // Only the prompt phase of the replica is used here
  logic                                 unused_replica;
  assign unused_replica = ^{codegen_telemetry_replica.sample, codegen_telemetry_replica.early,
                            codegen_telemetry_replica.prompt, codegen_telemetry_replica.late,
                            codegen_telemetry_replica.shaped, codegen_telemetry_replica.step,
                            codegen_telemetry_replica.epoch};

  // LOGARITHM
  apd_supervisor_log2 #(
      .FracBits(FracBits)
  ) u_log2 (
      .clk                  (clk),
      .rst_n                (rst_n),
      .telemetry_log2_start (log2_start),
      .telemetry_log2_value (log2_value),
      .log2_telemetry_done  (log2_done),
      .log2_telemetry_result(log2_result)
  );

  // Es/N0 = 2 C/(P - C) with C/P = m, so log2(Es/N0) = 1 + log2(m) - log2(1 - m).
  assign esn0_log = SumWidth'(4096) + SumWidth'(signed'({1'b0, log_metric_q}))
                  - SumWidth'(signed'({1'b0, log_rest_q}));
  assign cn0_log = esn0_q + rate_log_q;

  // BIAS CORRECTION
  // The raw value picks one entry of a 2^-3 log2 grid, clamped at both ends.
  assign index_offset = esn0_raw_q - SumWidth'(Esn0IndexLow);

  always_comb begin
    if (index_offset < 0) begin
      correction_index = '0;
    end else if (index_offset >= SumWidth'(Esn0Entries << Esn0IndexShift)) begin
      correction_index = 6'(Esn0Entries - 1);
    end else begin
      correction_index = index_offset[Esn0IndexShift+:6];
    end
  end

  always_comb begin
    log2_start = 1'b0;
    log2_value = '0;
    unique case (state_q)
      TlmStart: begin
        log2_start = 1'b1;
        log2_value = 32'(unsigned'(carrier_telemetry_metric[14:0]));
      end
      TlmLogMetric: begin
        log2_start = log2_done;
        log2_value = 32'd32768 - 32'(metric_q);
      end
      TlmLogRest: begin
        log2_start = log2_done;
        log2_value = rate_q;
      end
      default: ;
    endcase
  end

  // SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= TlmStart;
      usable_q       <= 1'b0;
      lock_q         <= 1'b0;
      metric_q       <= '0;
      rate_q         <= '0;
      doppler_q      <= '0;
      log_metric_q   <= '0;
      log_rest_q     <= '0;
      rate_log_q     <= '0;
      esn0_raw_q     <= '0;
      esn0_q         <= '0;
      product_q      <= '0;
      bit_q          <= '0;
      esn0_product_q <= '0;
      cn0_product_q  <= '0;
    end else begin
      unique case (state_q)
        // A metric of zero or below carries no estimate, so the logarithms are skipped.
        TlmStart: begin
          metric_q  <= carrier_telemetry_metric[14:0];
          rate_q    <= hostif_telemetry_hsym_rate;
          doppler_q <= carrier_telemetry_doppler;
          lock_q    <= carrier_telemetry_lock;
          usable_q  <= (carrier_telemetry_metric > 16'sd0) & (hostif_telemetry_hsym_rate != '0);
          product_q <= '0;
          bit_q     <= 5'(DopplerGainWidth - 1);
          if ((carrier_telemetry_metric > 16'sd0) & (hostif_telemetry_hsym_rate != '0)) begin
            state_q <= TlmLogMetric;
          end else begin
            state_q <= TlmDoppler;
          end
        end

        TlmLogMetric: begin
          if (log2_done) begin
            log_metric_q <= log2_result;
            state_q      <= TlmLogRest;
          end
        end

        TlmLogRest: begin
          if (log2_done) begin
            log_rest_q <= log2_result;
            state_q    <= TlmLogRate;
          end
        end

        TlmLogRate: begin
          if (log2_done) begin
            rate_log_q <= SumWidth'(signed'({1'b0, log2_result})) + SumWidth'(RateOffset);
            esn0_raw_q <= esn0_log;
            state_q    <= TlmDoppler;
          end
        end

        // Constant multiply, one gain bit per cycle from the top. The first cycle also adds the
        // bias correction.
        TlmDoppler: begin
          if (bit_q == 5'(DopplerGainWidth - 1)) begin
            esn0_q <= esn0_raw_q + SumWidth'(esn0_correction(correction_index));
          end
          product_q <= (product_q <<< 1)
                     + (DopplerGain[bit_q] ? ProductWidth'(doppler_q) : ProductWidth'(0));
          bit_q <= bit_q - 1'b1;
          if (bit_q == '0) begin
            state_q <= TlmScale;
          end
        end

        TlmScale: begin
          esn0_product_q <= (SumWidth + 14)'(esn0_q) * (SumWidth + 14)'(DbGain);
          cn0_product_q  <= (SumWidth + 14)'(cn0_log) * (SumWidth + 14)'(DbGain);
          state_q        <= TlmOutput;
        end

        TlmOutput: state_q <= TlmStart;

        default: state_q <= TlmStart;
      endcase
    end
  end

  // OUTPUT
  assign doppler_rounded = (product_q + ProductWidth'(524288)) >>> 20;

  always_comb begin
    doppler_hz = doppler_rounded[DopplerWidth-1:0];
    if (doppler_rounded > ProductWidth'(32'sh7FFF_FFFF)) begin
      doppler_hz = 32'sh7FFF_FFFF;
    end else if (doppler_rounded < -ProductWidth'(33'sh0_8000_0000)) begin
      doppler_hz = 32'sh8000_0000;
    end
  end

  // Both dB results stay well inside Q8.8 for every metric and rate, so they are not saturated.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_q <= TelemetryReset;
    end else begin
      if (state_q == TlmOutput) begin
        data_q.valid   <= lock_q & usable_q;
        data_q.doppler <= doppler_hz;
        if (usable_q) begin
          data_q.esn0 <= TelemetryDbWidth'((esn0_product_q + 32768) >>> 16);
          data_q.cn0  <= TelemetryDbWidth'((cn0_product_q + 32768) >>> 16);
        end else begin
          data_q.esn0 <= 16'sh8000;
          data_q.cn0  <= 16'sh8000;
        end
      end
      if (codegen_telemetry_replica.valid & ~codegen_telemetry_replica.slewing) begin
        data_q.code_phase <= codegen_telemetry_replica.phase;
      end
    end
  end

  assign telemetry_hostif_data = data_q;

endmodule
