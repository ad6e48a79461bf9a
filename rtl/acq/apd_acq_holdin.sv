// Hold-in energy of the tracking prompt and the PN lock indication.
module apd_acq_holdin
  import apd_pkg::*;
  import apd_acq_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  prompt_t                  carrier_acq_prompt,
    // Only the hold-in fields, M, N and the energy shift are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  acq_cfg_t                 hostif_acq_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     ctrl_holdin_active,
    input  logic                     ctrl_holdin_start,
    input  logic     [CellWidth-1:0] ctrl_holdin_threshold,
    output logic                     acq_supervisor_pn_lock,
    output logic                     acq_supervisor_pn_miss
);

  // INPUT REGISTER
  prompt_t prompt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prompt_q <= '0;
    end else begin
      prompt_q <= carrier_acq_prompt;
    end
  end

  // PIECE AND DWELL LENGTHS
  // Pieces longer than 48 samples are halved, so the dwell keeps the sample count of a search dwell.
  logic [SegLenWidth-1:0] cfg_seg_len;
  logic                   cfg_split;
  logic [SegLenWidth-1:0] cfg_piece_len;
  logic [DwellLenWidth:0] cfg_pieces;

  always_comb begin
    cfg_seg_len = hostif_acq_cfg.seg_len;
    if (cfg_seg_len < SegLenWidth'(SegLenMin)) cfg_seg_len = SegLenWidth'(SegLenMin);
    if (cfg_seg_len > SegLenWidth'(SegLenMax)) cfg_seg_len = SegLenWidth'(SegLenMax);
    cfg_split = (cfg_seg_len > SegLenWidth'(HoldinPieceMax));
    cfg_piece_len = cfg_split ? (cfg_seg_len >> 1) : cfg_seg_len;
    cfg_pieces = (hostif_acq_cfg.dwell_len == '0) ? (DwellLenWidth + 1)'(1)
        : (DwellLenWidth + 1)'(hostif_acq_cfg.dwell_len);
    if (cfg_split) cfg_pieces = cfg_pieces << 1;
  end

  // COHERENT PIECES
  logic                               running_q;
  logic                               sample;
  logic        [     SegLenWidth-1:0] piece_len_q;
  logic        [     DwellLenWidth:0] pieces_q;
  logic        [ InputShiftWidth-1:0] shift_q;
  logic        [EnergyShiftWidth-1:0] energy_shift_q;
  logic        [     SegLenWidth-1:0] sample_count_q;
  logic                               piece_first;
  logic                               piece_last;
  coh_t                               piece_q;
  coh_t                               piece_next;
  logic signed [     SampleWidth-1:0] sample_re;
  logic signed [     SampleWidth-1:0] sample_im;

  assign sample      = running_q && prompt_q.valid;
  assign piece_first = (sample_count_q == '0);
  assign piece_last  = (sample_count_q == piece_len_q - 1'b1);
  assign sample_re   = requantize(prompt_q.value.re, shift_q);
  assign sample_im   = requantize(prompt_q.value.im, shift_q);

  always_comb begin
    piece_next.re = accumulate(piece_q.re, sample_re, piece_first);
    piece_next.im = accumulate(piece_q.im, sample_im, piece_first);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_count_q <= '0;
      piece_q        <= '0;
    end else if (ctrl_holdin_start || !ctrl_holdin_active) begin
      sample_count_q <= '0;
    end else if (sample) begin
      sample_count_q <= piece_last ? '0 : sample_count_q + 1'b1;
      piece_q        <= piece_next;
    end
  end

  // PIECE ENERGY
  logic                   piece_done_q;
  coh_t                   piece_value_q;
  logic                   power_done_q;
  logic [ PowerWidth-1:0] power_q;
  logic                   energy_done_q;
  logic [EnergyWidth-1:0] energy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piece_done_q  <= 1'b0;
      piece_value_q <= '0;
      power_done_q  <= 1'b0;
      power_q       <= '0;
      energy_done_q <= 1'b0;
      energy_q      <= '0;
    end else begin
      piece_done_q  <= sample && piece_last && !ctrl_holdin_start;
      power_done_q  <= piece_done_q;
      energy_done_q <= power_done_q;
      if (sample && piece_last) begin
        piece_value_q <= piece_next;
      end
      if (piece_done_q) begin
        power_q <= power(piece_value_q, power_half(energy_shift_q));
      end
      if (power_done_q) begin
        energy_q <= EnergyWidth'(power_q >> energy_shift_q);
      end
    end
  end

  // DWELL
  logic [  CellWidth-1:0] total_q;
  logic [DwellLenWidth:0] piece_count_q;
  logic                   dwell_end;
  logic [  CellWidth-1:0] total_next;
  logic [  CellWidth-1:0] threshold_q;
  logic [            7:0] misses_q;
  logic [            7:0] miss_limit;
  logic                   lock_q;

  assign total_next = (piece_count_q == '0) ? CellWidth'(energy_q) : add_saturate(
      total_q, energy_q
  );
  assign dwell_end = energy_done_q && (piece_count_q == pieces_q - 1'b1);
  assign miss_limit = (hostif_acq_cfg.holdin_misses == '0) ? 8'd1 : hostif_acq_cfg.holdin_misses;

  // Lengths and shifts are taken at each dwell start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q      <= 1'b0;
      piece_len_q    <= SegLenWidth'(SegLenMin);
      pieces_q       <= (DwellLenWidth + 1)'(1);
      shift_q        <= '0;
      energy_shift_q <= '0;
    end else if (ctrl_holdin_start || (running_q && dwell_end) || !ctrl_holdin_active) begin
      running_q      <= ctrl_holdin_active;
      piece_len_q    <= cfg_piece_len;
      pieces_q       <= cfg_pieces;
      shift_q        <= hostif_acq_cfg.holdin_shift;
      energy_shift_q <= hostif_acq_cfg.energy_shift;
    end
  end

  // The product follows the floor about 25 cycles late, and hold-in can start 4 cycles after the
  // last verify dwell updates the floor, so the threshold is followed every cycle instead of
  // being taken at the dwell start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      threshold_q <= '1;
    end else begin
      threshold_q <= ctrl_holdin_threshold;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q       <= '0;
      piece_count_q <= '0;
    end else if (ctrl_holdin_start || !ctrl_holdin_active) begin
      total_q       <= '0;
      piece_count_q <= '0;
    end else if (energy_done_q) begin
      total_q       <= total_next;
      piece_count_q <= dwell_end ? '0 : piece_count_q + 1'b1;
    end
  end

  // LOCK
  logic miss_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_q <= 1'b0;
    end else begin
      miss_q <= ctrl_holdin_active && !ctrl_holdin_start && dwell_end && !(total_next > threshold_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      misses_q <= '0;
      lock_q   <= 1'b0;
    end else if (!ctrl_holdin_active) begin
      misses_q <= '0;
      lock_q   <= 1'b0;
    end else if (ctrl_holdin_start) begin
      misses_q <= '0;
      lock_q   <= 1'b1;
    end else if (dwell_end) begin
      if (total_next > threshold_q) begin
        misses_q <= '0;
        lock_q   <= 1'b1;
      end else begin
        if (misses_q != '1) begin
          misses_q <= misses_q + 1'b1;
        end
        if (9'(misses_q) + 9'd1 >= 9'(miss_limit)) begin
          lock_q <= 1'b0;
        end
      end
    end
  end

  assign acq_supervisor_pn_lock = lock_q;
  assign acq_supervisor_pn_miss = miss_q;

endmodule
