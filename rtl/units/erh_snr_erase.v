module erh_snr_erase (
    clk,
    rst_n,
    snr_valid_s2,
    snr_first_s2,
    snr_last_s2,
    snr_pay_s2,
    snr_ptr_s2,
    snr_part_outer,
    snr_part_excess,
    snr_m4_done,
    snr_m4_power,
    snr_m4_square,
    snr_limit_outer,
    snr_limit_inner,
    snr_erase_enable,
    ers_dec_valid,
    ers_dec_erase,
    ers_dec_ptr,
    ers_dec_power,
    ers_dec_square,
    ers_dec_first,
    ers_dec_last
);

  parameter DELAY_PTR_WIDTH = 6;

  /* verilator lint_off UNUSEDPARAM */
  // the shared include files define constants for every unit
  `include "erh_snr.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire snr_valid_s2;
  input wire snr_first_s2;
  input wire snr_last_s2;
  input wire snr_pay_s2;
  input wire [DELAY_PTR_WIDTH:0] snr_ptr_s2;
  input wire snr_part_outer;
  input wire signed [ERH_SNR_EXCESS_WIDTH-1:0] snr_part_excess;
  input wire snr_m4_done;
  input wire [ERH_SNR_POWER_WIDTH-1:0] snr_m4_power;
  input wire [ERH_SNR_SQUARE_WIDTH-1:0] snr_m4_square;
  input wire [ERH_SNR_LIMIT_WIDTH-1:0] snr_limit_outer;
  input wire [ERH_SNR_LIMIT_WIDTH-1:0] snr_limit_inner;
  input wire snr_erase_enable;

  output reg ers_dec_valid;
  output reg ers_dec_erase;
  output reg [DELAY_PTR_WIDTH:0] ers_dec_ptr;
  output reg [ERH_SNR_POWER_WIDTH-1:0] ers_dec_power;
  output reg [ERH_SNR_SQUARE_WIDTH-1:0] ers_dec_square;
  output reg ers_dec_first;
  output reg ers_dec_last;

  localparam EXCESS_WIDTH = ERH_SNR_EXCESS_WIDTH;
  localparam PAIR_WIDTH = EXCESS_WIDTH + 1;
  localparam WINDOW_WIDTH = EXCESS_WIDTH + 3;

  // segment position of each payload symbol
  reg [7:0] ers_seg_pos;
  reg [7:0] ers_pos_m;
  reg ers_end_m;
  reg ers_last_m;
  reg [DELAY_PTR_WIDTH:0] ers_ptr_m;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ers_seg_pos <= 8'd0;
    end else if (snr_valid_s2) begin
      ers_seg_pos <= (snr_first_s2 || !snr_pay_s2) ? 8'd0 : ers_seg_pos + 8'd1;
    end
  end

  always @(posedge clk) begin
    if (snr_pay_s2) begin
      ers_pos_m  <= ers_seg_pos;
      ers_end_m  <= (ers_seg_pos == 8'd255) || snr_last_s2;
      ers_last_m <= snr_last_s2;
      ers_ptr_m  <= snr_ptr_s2;
    end
  end

  // excess over noise and ring threshold
  wire signed [EXCESS_WIDTH-1:0] ers_limit = $signed(
      {{(EXCESS_WIDTH - ERH_SNR_LIMIT_WIDTH) {1'b0}}, snr_part_outer ? snr_limit_outer : snr_limit_inner}
  );
  wire signed [EXCESS_WIDTH-1:0] ers_excess = snr_part_excess - ers_limit;

  // excess history, newest first
  reg signed [EXCESS_WIDTH-1:0] ers_hist_excess[0:7];
  reg [ERH_SNR_POWER_WIDTH-1:0] ers_hist_power[0:3];
  reg [ERH_SNR_SQUARE_WIDTH-1:0] ers_hist_square[0:3];
  reg [DELAY_PTR_WIDTH:0] ers_hist_ptr[0:3];
  reg [3:0] ers_hist_count;
  reg ers_valid_h;
  reg [3:0] ers_mask_h;
  reg ers_last_h;
  integer hist_index;

  wire ers_burst_start = snr_valid_s2 && snr_first_s2;
  wire [3:0] ers_count_next = (ers_hist_count == 4'd8) ? 4'd8 : ers_hist_count + 4'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (hist_index = 0; hist_index < 8; hist_index = hist_index + 1) begin
        ers_hist_excess[hist_index] <= {EXCESS_WIDTH{1'b0}};
      end
      ers_hist_count <= 4'd0;
      ers_valid_h <= 1'b0;
      ers_mask_h <= 4'd0;
      ers_last_h <= 1'b0;
    end else begin
      ers_valid_h <= snr_m4_done;
      if (ers_burst_start) begin
        for (hist_index = 0; hist_index < 8; hist_index = hist_index + 1) begin
          ers_hist_excess[hist_index] <= {EXCESS_WIDTH{1'b0}};
        end
        ers_hist_count <= 4'd0;
      end else if (snr_m4_done) begin
        ers_hist_excess[0] <= ers_excess;
        for (hist_index = 1; hist_index < 8; hist_index = hist_index + 1) begin
          ers_hist_excess[hist_index] <= ers_hist_excess[hist_index-1];
        end
        ers_hist_count <= ers_count_next;
      end
      if (snr_m4_done) begin
        ers_mask_h <= {
          ers_pos_m >= 8'd3,
          ers_end_m && ers_pos_m >= 8'd2,
          ers_end_m && ers_pos_m >= 8'd1,
          ers_end_m
        };
        ers_last_h <= ers_last_m;
      end
    end
  end

  always @(posedge clk) begin
    if (snr_m4_done) begin
      ers_hist_power[0] <= snr_m4_power;
      ers_hist_square[0] <= snr_m4_square;
      ers_hist_ptr[0] <= ers_ptr_m;
      for (hist_index = 1; hist_index < 4; hist_index = hist_index + 1) begin
        ers_hist_power[hist_index] <= ers_hist_power[hist_index-1];
        ers_hist_square[hist_index] <= ers_hist_square[hist_index-1];
        ers_hist_ptr[hist_index] <= ers_hist_ptr[hist_index-1];
      end
    end
  end

  // window sums in two steps
  reg ers_valid_e0;
  reg [3:0] ers_mask_e0;
  reg ers_last_e0;
  reg [3:0] ers_count_e0;
  reg signed [PAIR_WIDTH-1:0] ers_pair_e0[0:3];
  reg signed [EXCESS_WIDTH-1:0] ers_excess4_e0;
  reg signed [EXCESS_WIDTH-1:0] ers_excess6_e0;
  reg [ERH_SNR_POWER_WIDTH-1:0] ers_power_e0[0:3];
  reg [ERH_SNR_SQUARE_WIDTH-1:0] ers_square_e0[0:3];
  reg [DELAY_PTR_WIDTH:0] ers_ptr_e0[0:3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ers_valid_e0 <= 1'b0;
    end else begin
      ers_valid_e0 <= ers_valid_h;
    end
  end

  always @(posedge clk) begin
    if (ers_valid_h) begin
      ers_mask_e0  <= ers_mask_h;
      ers_last_e0  <= ers_last_h;
      ers_count_e0 <= ers_hist_count;
      for (hist_index = 0; hist_index < 4; hist_index = hist_index + 1) begin
        ers_pair_e0[hist_index] <= {ers_hist_excess[2*hist_index][EXCESS_WIDTH-1], ers_hist_excess[2*hist_index]} +
            {ers_hist_excess[2*hist_index+1][EXCESS_WIDTH-1], ers_hist_excess[2*hist_index+1]};
        ers_power_e0[hist_index] <= ers_hist_power[hist_index];
        ers_square_e0[hist_index] <= ers_hist_square[hist_index];
        ers_ptr_e0[hist_index] <= ers_hist_ptr[hist_index];
      end
      ers_excess4_e0 <= ers_hist_excess[4];
      ers_excess6_e0 <= ers_hist_excess[6];
    end
  end

  // the scan takes one lookahead a = 3, 2, 1, 0 per clock
  reg [3:0] ers_scan_mask;
  reg [3:0] ers_scan_run;
  reg ers_scan_last;
  reg [3:0] ers_scan_count;
  reg signed [WINDOW_WIDTH-1:0] ers_window[0:3];
  reg [ERH_SNR_POWER_WIDTH-1:0] ers_scan_power[0:3];
  reg [ERH_SNR_SQUARE_WIDTH-1:0] ers_scan_square[0:3];
  reg [DELAY_PTR_WIDTH:0] ers_scan_ptr[0:3];
  reg [1:0] ers_scan_step;

  wire signed [WINDOW_WIDTH-1:0] ers_pair_wide[0:3];
  genvar pair_index;
  generate
    for (pair_index = 0; pair_index < 4; pair_index = pair_index + 1) begin : g_pair
      assign ers_pair_wide[pair_index] = {
        {(WINDOW_WIDTH - PAIR_WIDTH) {ers_pair_e0[pair_index][PAIR_WIDTH-1]}}, ers_pair_e0[pair_index]
      };
    end
  endgenerate
  wire signed [WINDOW_WIDTH-1:0] ers_excess4_wide = {
    {(WINDOW_WIDTH - EXCESS_WIDTH) {ers_excess4_e0[EXCESS_WIDTH-1]}}, ers_excess4_e0
  };
  wire signed [WINDOW_WIDTH-1:0] ers_excess6_wide = {
    {(WINDOW_WIDTH - EXCESS_WIDTH) {ers_excess6_e0[EXCESS_WIDTH-1]}}, ers_excess6_e0
  };
  wire signed [WINDOW_WIDTH-1:0] ers_front = ers_pair_wide[0] + ers_pair_wide[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ers_scan_run  <= 4'd0;
      ers_scan_step <= 2'd0;
    end else begin
      ers_scan_run  <= {ers_scan_run[2:0], ers_valid_e0};
      ers_scan_step <= ers_valid_e0 ? 2'd3 : ers_scan_step - 2'd1;
    end
  end

  always @(posedge clk) begin
    if (ers_valid_e0) begin
      ers_scan_mask  <= ers_mask_e0;
      ers_scan_last  <= ers_last_e0;
      ers_scan_count <= ers_count_e0;
      ers_window[0]  <= ers_front + ers_excess4_wide;
      ers_window[1]  <= ers_front + ers_pair_wide[2];
      ers_window[2]  <= ers_front + ers_pair_wide[2] + ers_excess6_wide;
      ers_window[3]  <= ers_front + ers_pair_wide[2] + ers_pair_wide[3];
      for (hist_index = 0; hist_index < 4; hist_index = hist_index + 1) begin
        ers_scan_power[hist_index] <= ers_power_e0[hist_index];
        ers_scan_square[hist_index] <= ers_square_e0[hist_index];
        ers_scan_ptr[hist_index] <= ers_ptr_e0[hist_index];
      end
    end
  end

  // window of the selected symbol
  wire [1:0] ers_ahead = ers_scan_step;

  reg ers_sel_valid;
  reg ers_sel_negative;
  reg [ERH_SNR_POWER_WIDTH-1:0] ers_sel_power;
  reg [ERH_SNR_SQUARE_WIDTH-1:0] ers_sel_square;
  reg [DELAY_PTR_WIDTH:0] ers_sel_ptr;
  reg ers_sel_first;
  reg ers_sel_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ers_sel_valid <= 1'b0;
    end else begin
      ers_sel_valid <= (|ers_scan_run) && ers_scan_mask[ers_ahead];
    end
  end

  always @(posedge clk) begin
    if (|ers_scan_run) begin
      ers_sel_negative <= ers_window[ers_ahead][WINDOW_WIDTH-1];
      ers_sel_power <= ers_scan_power[ers_ahead];
      ers_sel_square <= ers_scan_square[ers_ahead];
      ers_sel_ptr <= ers_scan_ptr[ers_ahead];
      ers_sel_first <= (ers_scan_count == {2'd0, ers_ahead} + 4'd1);
      ers_sel_last <= ers_scan_last && (ers_ahead == 2'd0);
    end
  end

  // decision
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ers_dec_valid <= 1'b0;
    end else begin
      ers_dec_valid <= ers_sel_valid;
    end
  end

  always @(posedge clk) begin
    if (ers_sel_valid) begin
      ers_dec_erase <= ers_sel_negative && snr_erase_enable;
      ers_dec_ptr <= ers_sel_ptr;
      ers_dec_power <= ers_sel_power;
      ers_dec_square <= ers_sel_square;
      ers_dec_first <= ers_sel_first;
      ers_dec_last <= ers_sel_last;
    end
  end

endmodule
