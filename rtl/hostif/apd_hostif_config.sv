// Shadow and active configuration sets with the apply check.
module apd_hostif_config
  import apd_pkg::*;
  import apd_hostif_pkg::*;
  import apd_hostif_map_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         apb_regs_write,
    input  logic      [ApbAddrWidth-1:0] apb_regs_addr,
    input  logic      [    RegWidth-1:0] apb_regs_merged,
    input  logic                         apb_config_apply,
    input  rx_state_e                    supervisor_hostif_state,
    output logic      [    RegWidth-1:0] config_apb_rdata,
    output logic                         config_apb_mapped,
    output logic                         config_apb_read_only,
    output cfg_set_t                     config_chain_active,
    output logic                         config_irq_apply_error    // pulse, apply refused
);

  cfg_set_t                    shadow_q;
  cfg_set_t                    active_q;
  logic                        shadow_write;
  logic                        apply_refused;
  logic                        structural_refused;
  logic                        range_refused;
  logic     [ApbAddrWidth-1:0] shadow_addr;
  logic                        in_active_window;

  // DECODE
  // The active set is the read-only image of the shadow set, ActiveOffset higher.
  assign in_active_window = (apb_regs_addr & ActiveOffset) != '0;
  assign shadow_addr      = apb_regs_addr & ~ActiveOffset;

  always_comb begin
    config_apb_mapped    = cfg_mapped(shadow_addr);
    config_apb_read_only = in_active_window;
    if (in_active_window) begin
      config_apb_rdata = cfg_read(active_q, shadow_addr);
    end else begin
      config_apb_rdata = cfg_read(shadow_q, shadow_addr);
    end
    if (apb_regs_addr == RegApply) begin
      config_apb_mapped    = 1'b1;
      config_apb_read_only = 1'b0;
      config_apb_rdata     = '0;
    end
  end

  // SHADOW SET
  assign shadow_write = apb_regs_write & cfg_mapped(apb_regs_addr) & ~in_active_window;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= CfgReset;
    end else if (shadow_write) begin
      shadow_q <= cfg_write(shadow_q, apb_regs_addr, apb_regs_merged);
    end
  end

  // APPLY
  // Values that put a unit outside its documented operation refuse the apply in every state.
  always_comb begin
    range_refused = (shadow_q.frontend.agc_ref < AgcRefMin)
                  | (shadow_q.frontend.agc_ref > AgcRefMax);
    range_refused |= shadow_q.frontend.agc_shift < AgcShiftMin;
    range_refused |= (shadow_q.codegen.chip_rate < ChipRateMin)
                   | (shadow_q.codegen.chip_rate > ChipRateMax);
    range_refused |= (shadow_q.symsync.hsym_rate < HsymRateMin)
                   | (shadow_q.symsync.hsym_rate > HsymRateMax);
    range_refused |= $signed(shadow_q.carrier.sweep_low) >= $signed(shadow_q.carrier.sweep_high);
    range_refused |= shadow_q.carrier.sweep_step == '0;
  end

  assign structural_refused = (supervisor_hostif_state != RxIdle) & cfg_structural_differs(
      shadow_q, active_q
  );
  assign apply_refused = structural_refused | range_refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= CfgReset;
    end else if (apb_config_apply & ~apply_refused) begin
      active_q <= shadow_q;
    end
  end

  assign config_chain_active    = active_q;
  assign config_irq_apply_error = apb_config_apply & apply_refused;

endmodule
