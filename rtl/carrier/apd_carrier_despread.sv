// Prompt despreader and split half-symbol arms.
module apd_carrier_despread
  import apd_pkg::*;
  import apd_carrier_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          replica_despread_valid,
    input  bb_cplx_t                      replica_despread_sample,
    input  logic signed [ShapedWidth-1:0] replica_despread_shaped,
    input  logic                          hsym_despread_valid,
    input  logic                          carrier_despread_arms_on,
    output prompt_t                       carrier_chain_prompt,
    output arm_dump_t                     despread_loop_dump
);

  // PRODUCT STAGE
  logic                           take_sample;
  logic                           product_valid_s1;
  logic signed [ProductWidth-1:0] product_re_s1;
  logic signed [ProductWidth-1:0] product_im_s1;

  assign take_sample = replica_despread_valid & carrier_despread_arms_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid_s1 <= 1'b0;
    end else begin
      product_valid_s1 <= take_sample;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_re_s1 <= '0;
      product_im_s1 <= '0;
    end else if (take_sample) begin
      product_re_s1 <= replica_despread_sample.re * replica_despread_shaped;
      product_im_s1 <= replica_despread_sample.im * replica_despread_shaped;
    end
  end

  // ROUND AND SATURATE
  function automatic logic signed [PromptWidth-1:0] scale_product(
      logic signed [ProductWidth-1:0] product);
    logic signed [ProductWidth:0] shifted;
    shifted = ($signed({product[ProductWidth-1], product}) + 21'sd4) >>> PromptShift;
    if (shifted > 21'sd32767) begin
      return 16'sh7fff;
    end
    return shifted[PromptWidth-1:0];
  endfunction

  prompt_cplx_t prompt_value_s1;

  assign prompt_value_s1.re = scale_product(product_re_s1);
  assign prompt_value_s1.im = scale_product(product_im_s1);

  // PROMPT OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_chain_prompt.valid <= 1'b0;
    end else begin
      carrier_chain_prompt.valid <= product_valid_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_chain_prompt.value <= '0;
    end else if (product_valid_s1) begin
      carrier_chain_prompt.value <= prompt_value_s1;
    end
  end

  // ARM ACCUMULATORS
  function automatic logic signed [ArmWidth-1:0] add_saturate(logic signed [ArmWidth-1:0] sum,
                                                              logic signed [PromptWidth-1:0] value);
    logic signed [ArmWidth:0] wide;
    wide = {sum[ArmWidth-1], sum} + {{(ArmWidth - PromptWidth + 1) {value[PromptWidth-1]}}, value};
    if (wide[ArmWidth] != wide[ArmWidth-1]) begin
      return {wide[ArmWidth], {(ArmWidth - 1) {~wide[ArmWidth]}}};
    end
    return wide[ArmWidth-1:0];
  endfunction

  logic                        hsym_take;
  logic                        arm_update;
  logic       [CountWidth-1:0] count_q;  // samples in the current half-symbol
  logic       [CountWidth-1:0] last_count_q;  // samples in the previous one
  logic                        second_part;
  logic       [CountWidth-1:0] split_count;
  logic       [CountWidth-1:0] count_base;
  arm_parts_t                  arms_q;
  arm_parts_t                  arms_base;
  arm_parts_t                  arms_next;

  assign hsym_take   = hsym_despread_valid & carrier_despread_arms_on;
  assign arm_update  = hsym_take | product_valid_s1 | ~carrier_despread_arms_on;
  assign split_count = hsym_take ? count_q : last_count_q;
  assign second_part = count_base >= (split_count >> 1);

  // A strobe that meets a new product closes the old half-symbol, and the product opens the next
  always_comb begin
    arms_base = (hsym_take || !carrier_despread_arms_on) ? '0 : arms_q;
    arms_next = arms_base;
    if (product_valid_s1) begin
      if (second_part) begin
        arms_next.i2 = add_saturate(arms_base.i2, prompt_value_s1.re);
        arms_next.q2 = add_saturate(arms_base.q2, prompt_value_s1.im);
      end else begin
        arms_next.i1 = add_saturate(arms_base.i1, prompt_value_s1.re);
        arms_next.q1 = add_saturate(arms_base.q1, prompt_value_s1.im);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arms_q <= '0;
    end else if (arm_update) begin
      arms_q <= arms_next;
    end
  end

  // SAMPLE COUNT
  assign count_base = (hsym_take || !carrier_despread_arms_on) ? '0 : count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (arm_update) begin
      if (product_valid_s1 && count_base != '1) begin
        count_q <= count_base + 1'b1;
      end else begin
        count_q <= count_base;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_count_q <= '0;
    end else if (hsym_take) begin
      last_count_q <= count_q;
    end
  end

  // DUMP TO THE LOOP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      despread_loop_dump.valid <= 1'b0;
    end else begin
      despread_loop_dump.valid <= hsym_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      despread_loop_dump.parts <= '0;
    end else if (hsym_take) begin
      despread_loop_dump.parts <= arms_q;
    end
  end

endmodule
