module erh_sync_uwfreq (
    clk,
    rst_n,
    uwf_clear,
    uwf_valid,
    uwf_angle,
    uwf_mag,
    uwf_done,
    uwf_step,
    uwf_mid,
    uwf_level
);

  // the shared include file defines more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  `include "erh_sync.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire uwf_clear;
  input wire uwf_valid;
  input wire [ERH_SYNC_ANGLE_WIDTH-1:0] uwf_angle;
  input wire [ERH_SYNC_MAG_WIDTH-1:0] uwf_mag;
  output reg uwf_done;
  output reg [ERH_SYNC_ACC_WIDTH-1:0] uwf_step;
  output reg [ERH_SYNC_ACC_WIDTH-1:0] uwf_mid;
  output reg [ERH_SYNC_MAG_WIDTH-1:0] uwf_level;

  localparam [2:0] LAST_SEGMENT = 3'd7;
  localparam UW = 20;
  localparam AW = 26;

  reg         [    2:0] uwf_count;
  reg         [   15:0] uwf_prev;
  reg signed  [ UW-1:0] uwf_unwrapped_s1;
  reg         [    1:0] uwf_weight_s1;
  reg                   uwf_negative_s1;
  reg                   uwf_negative_s2;
  reg signed  [ AW+1:0] uwf_fit_triple_s4;
  reg                   uwf_last_s5;
  wire signed [ UW+4:0] uwf_unwrapped_wide;
  reg                   uwf_valid_s1;
  reg                   uwf_last_s1;
  reg signed  [ UW+4:0] uwf_product_s2;
  reg                   uwf_valid_s2;
  reg                   uwf_last_s2;
  reg signed  [ AW-1:0] uwf_fit;
  reg signed  [ UW+2:0] uwf_sum;
  reg         [   22:0] uwf_mag_sum;
  reg                   uwf_last_s3;
  // the step keeps bits 39:16 of the scaled fit
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [AW+16:0] uwf_step_product_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                   uwf_last_s4;

  wire        [   15:0] uwf_diff;
  wire signed [ UW-1:0] uwf_unwrapped_next;
  // the mid phase keeps the low 19 bits of the angle sum, a wrap of whole turns
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ UW+2:0] uwf_sum_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign uwf_diff = uwf_angle - uwf_prev;
  assign uwf_unwrapped_next = (uwf_count == 3'd0) ? {{(UW - 16) {uwf_angle[15]}}, uwf_angle} :
                                                    uwf_unwrapped_s1 + {{(UW - 16) {uwf_diff[15]}}, uwf_diff};
  assign uwf_unwrapped_wide = {{5{uwf_unwrapped_s1[UW-1]}}, uwf_unwrapped_s1};
  assign uwf_sum_next = uwf_sum + {{3{uwf_unwrapped_s1[UW-1]}}, uwf_unwrapped_s1};

  // unwrap each segment angle against the previous one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uwf_count <= 3'd0;
      uwf_prev <= 16'd0;
      uwf_unwrapped_s1 <= {UW{1'b0}};
      uwf_weight_s1 <= 2'd0;
      uwf_negative_s1 <= 1'b0;
      uwf_valid_s1 <= 1'b0;
      uwf_last_s1 <= 1'b0;
    end else begin
      uwf_valid_s1 <= 1'b0;
      uwf_last_s1  <= 1'b0;
      if (uwf_clear) begin
        uwf_count <= 3'd0;
      end else if (uwf_valid) begin
        uwf_count <= uwf_count + 3'd1;
        uwf_prev <= uwf_angle;
        uwf_unwrapped_s1 <= uwf_unwrapped_next;
        uwf_weight_s1 <= uwf_count[2] ? uwf_count[1:0] : ~uwf_count[1:0];
        uwf_negative_s1 <= !uwf_count[2];
        uwf_valid_s1 <= 1'b1;
        uwf_last_s1 <= (uwf_count == LAST_SEGMENT);
      end
    end
  end

  // weighted line fit, the product is registered before it is summed
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uwf_product_s2 <= {(UW + 5) {1'b0}};
      uwf_valid_s2 <= 1'b0;
      uwf_last_s2 <= 1'b0;
      uwf_fit <= {AW{1'b0}};
      uwf_sum <= {(UW + 3) {1'b0}};
      uwf_mag_sum <= 23'd0;
      uwf_last_s3 <= 1'b0;
      uwf_step_product_s4 <= {(AW + 17) {1'b0}};
      uwf_last_s4 <= 1'b0;
      uwf_last_s5 <= 1'b0;
      uwf_fit_triple_s4 <= {(AW + 2) {1'b0}};
      uwf_negative_s2 <= 1'b0;
      uwf_done <= 1'b0;
      uwf_step <= 24'd0;
      uwf_mid <= 24'd0;
      uwf_level <= 20'd0;
    end else begin
      // |2j - 7| is 1, 3, 5 or 7, made with one adder
      uwf_product_s2 <= (uwf_weight_s1 == 2'd3) ? (uwf_unwrapped_wide <<< 3) - uwf_unwrapped_wide :
                        (uwf_weight_s1 == 2'd2) ? (uwf_unwrapped_wide <<< 2) + uwf_unwrapped_wide :
                        (uwf_weight_s1 == 2'd1) ? (uwf_unwrapped_wide <<< 1) + uwf_unwrapped_wide :
                        uwf_unwrapped_wide;
      uwf_negative_s2 <= uwf_negative_s1;
      uwf_valid_s2 <= uwf_valid_s1;
      uwf_last_s2 <= uwf_last_s1;
      uwf_last_s3 <= uwf_valid_s2 && uwf_last_s2;
      uwf_last_s4 <= uwf_last_s3;

      if (uwf_clear) begin
        uwf_fit <= {AW{1'b0}};
        uwf_sum <= {(UW + 3) {1'b0}};
        uwf_mag_sum <= 23'd0;
        uwf_done <= 1'b0;
      end else begin
        if (uwf_valid_s1) begin
          uwf_sum <= uwf_sum_next;
        end
        if (uwf_valid_s2) begin
          uwf_fit <= uwf_negative_s2 ? uwf_fit - {{(AW - UW - 5) {uwf_product_s2[UW+4]}}, uwf_product_s2} :
                                       uwf_fit + {{(AW - UW - 5) {uwf_product_s2[UW+4]}}, uwf_product_s2};
        end
        if (uwf_valid) begin
          uwf_mag_sum <= uwf_mag_sum + {3'd0, uwf_mag};
        end
      end

      // step scale round(2^24 / 672) = 24966 = 3 (2^13 + 2^7 + 2), in two registered steps
      uwf_fit_triple_s4 <= {uwf_fit[AW-1], uwf_fit[AW-1], uwf_fit} + {uwf_fit[AW-1], uwf_fit, 1'b0};
      uwf_step_product_s4 <= {{2{uwf_fit_triple_s4[AW+1]}}, uwf_fit_triple_s4, 13'd0} +
                             {{8{uwf_fit_triple_s4[AW+1]}}, uwf_fit_triple_s4, 7'd0} +
                             {{14{uwf_fit_triple_s4[AW+1]}}, uwf_fit_triple_s4, 1'b0};
      uwf_last_s5 <= uwf_last_s4;
      if (uwf_last_s5) begin
        uwf_step  <= uwf_step_product_s4[39:16];
        // mean of the segment angles, the phase at the uw centre
        uwf_mid   <= {uwf_sum[18:0], 5'd0};
        uwf_level <= uwf_mag_sum[22:3];
        uwf_done  <= 1'b1;
      end
    end
  end

endmodule
