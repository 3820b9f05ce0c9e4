module erh_sync_phase_loop (
    clk,
    rst_n,
    cfg_sync_phase,
    lp_start,
    lp_pilot_burst,
    lp_track,
    lp_err_valid,
    lp_err,
    lp_load,
    lp_load_phase,
    lp_load_freq,
    lp_pilot,
    lp_choice,
    lp_faded,
    lp_first_pilot,
    lp_phase_jump,
    lp_freq_jump,
    lp_angle
);

  // the shared include file defines more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  `include "erh_sync.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AW = ERH_SYNC_ACC_WIDTH;
  localparam EW = ERH_SYNC_ERR_WIDTH;
  // the loop takes no errors from this many symbols after a faded pilot
  localparam [5:0] FREEZE_SYMBOLS = 6'd32;
  // a burst without pilots follows the uw frequency error alone, so its loop is faster
  localparam [4:0] OPEN_KP_CUT = 5'd1;
  localparam [4:0] OPEN_KI_CUT = 5'd2;

  input wire clk;
  input wire rst_n;
  // bits 7:5 and 15:13 of the phase gain register are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ERH_SYNC_PHASE_WIDTH-1:0] cfg_sync_phase;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire lp_start;
  input wire lp_pilot_burst;
  input wire lp_track;
  input wire lp_err_valid;
  input wire [EW-1:0] lp_err;
  input wire lp_load;
  input wire [AW-1:0] lp_load_phase;
  input wire [AW-1:0] lp_load_freq;
  input wire lp_pilot;
  input wire lp_choice;
  input wire lp_faded;
  input wire lp_first_pilot;
  input wire [AW-1:0] lp_phase_jump;
  input wire [AW-1:0] lp_freq_jump;
  output wire [ERH_SYNC_ANGLE_WIDTH-1:0] lp_angle;

  reg  [AW-1:0] lp_phase;
  reg  [AW-1:0] lp_freq;
  reg  [AW-1:0] lp_freq_good;
  reg           lp_hold;
  reg  [   5:0] lp_frozen;
  wire          lp_anchor;
  wire          lp_restore;

  assign lp_angle   = lp_phase[AW-1:AW-ERH_SYNC_ANGLE_WIDTH];
  assign lp_anchor  = lp_pilot || lp_choice;
  assign lp_restore = lp_pilot && lp_faded;

  // the error of tracked symbol n is applied once symbol n + 2 has taken its phase, so the lag is counted in symbols
  reg  [ 2:0] lp_err_gap;
  reg  [EW:0] lp_err_queue      [0:1];
  reg  [ 1:0] lp_err_count;
  wire [EW:0] lp_err_arrival;
  wire [EW:0] lp_err_head;
  wire        lp_err_head_valid;
  wire        lp_err_due;
  wire        lp_err_apply;
  wire        lp_err_apply_used;
  wire        lp_err_from_queue;
  wire        lp_err_push;

  // the errors of the symbols after the block arrive only once the block has been measured
  assign lp_err_arrival = {!lp_hold && (lp_frozen == 6'd0), lp_err};
  assign lp_err_head = (lp_err_count != 2'd0) ? lp_err_queue[0] : lp_err_arrival;
  assign lp_err_head_valid = (lp_err_count != 2'd0) || lp_err_valid;
  assign lp_err_due = (lp_err_gap >= 3'd3) || ((lp_err_gap == 3'd2) && lp_track);
  assign lp_err_apply = lp_err_head_valid && lp_err_due;
  assign lp_err_apply_used = lp_err_apply && lp_err_head[EW];
  assign lp_err_from_queue = lp_err_apply && (lp_err_count != 2'd0);
  assign lp_err_push = lp_err_valid && ((lp_err_count != 2'd0) || !lp_err_apply);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_err_gap <= 3'd0;
      lp_err_count <= 2'd0;
      lp_err_queue[0] <= {(EW + 1) {1'b0}};
      lp_err_queue[1] <= {(EW + 1) {1'b0}};
    end else if (lp_start) begin
      lp_err_gap   <= 3'd0;
      lp_err_count <= 2'd0;
    end else begin
      lp_err_gap <= lp_err_gap + {2'd0, lp_track} - {2'd0, lp_err_apply};
      if (lp_err_from_queue) begin
        lp_err_queue[0] <= lp_err_queue[1];
      end
      if (lp_err_push) begin
        if (lp_err_count == {1'b0, lp_err_from_queue}) begin
          lp_err_queue[0] <= lp_err_arrival;
        end else begin
          lp_err_queue[1] <= lp_err_arrival;
        end
      end
      lp_err_count <= lp_err_count + {1'b0, lp_err_push} - {1'b0, lp_err_from_queue};

      // a faded block's last errors still wait here, so they pass with no effect once the loop is restored
      if (lp_restore) begin
        lp_err_queue[0][EW] <= 1'b0;
        lp_err_queue[1][EW] <= 1'b0;
      end
    end
  end

  // loop gains of the burst, taken at its start as the timing loop takes its own
  reg  [4:0] lp_kp_burst;
  reg  [4:0] lp_ki_burst;
  wire [4:0] lp_kp_reg;
  wire [4:0] lp_ki_reg;
  wire [4:0] lp_kp_open;
  wire [4:0] lp_ki_open;

  assign lp_kp_reg  = cfg_sync_phase[4:0];
  assign lp_ki_reg  = cfg_sync_phase[12:8];
  assign lp_kp_open = (lp_kp_reg > OPEN_KP_CUT) ? lp_kp_reg - OPEN_KP_CUT : 5'd0;
  assign lp_ki_open = (lp_ki_reg > OPEN_KI_CUT) ? lp_ki_reg - OPEN_KI_CUT : 5'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_kp_burst <= 5'd0;
      lp_ki_burst <= 5'd0;
    end else if (lp_start) begin
      lp_kp_burst <= lp_pilot_burst ? lp_kp_reg : lp_kp_open;
      lp_ki_burst <= lp_pilot_burst ? lp_ki_reg : lp_ki_open;
    end
  end

  // loop filter, the phase also steps by the frequency at every tracked symbol
  wire signed [AW-1:0] lp_err_wide;
  wire signed [AW-1:0] lp_err_prop;
  wire signed [AW-1:0] lp_err_int;

  assign lp_err_wide = {lp_err_head[EW-1:0], {(AW - EW) {1'b0}}};
  assign lp_err_prop = lp_err_wide >>> lp_kp_burst;
  assign lp_err_int  = lp_err_wide >>> lp_ki_burst;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_phase <= {AW{1'b0}};
      lp_freq <= {AW{1'b0}};
      lp_freq_good <= {AW{1'b0}};
      lp_hold <= 1'b0;
      lp_frozen <= 6'd0;
    end else begin
      // the loop starts on the first payload symbol
      if (lp_load) begin
        lp_phase <= lp_load_phase;
        lp_freq <= lp_load_freq;
        lp_freq_good <= lp_load_freq;
      end else begin
        lp_phase <= lp_phase + (lp_track ? lp_freq : {AW{1'b0}}) + (lp_err_apply_used ? lp_err_prop : {AW{1'b0}}) +
            lp_phase_jump;
        // a faded pilot puts the loop back on the frequency of the last good one
        if (lp_restore) begin
          lp_freq <= lp_freq_good;
        end else begin
          lp_freq <= lp_freq + (lp_err_apply_used ? lp_err_int : {AW{1'b0}}) + lp_freq_jump;
        end
        if (lp_anchor && !lp_restore) begin
          lp_freq_good <= lp_freq + lp_freq_jump;
        end
      end

      if (lp_err_valid && (lp_frozen != 6'd0)) begin
        lp_frozen <= lp_frozen - 6'd1;
      end

      // a burst with a pilot block ignores the error until the first pilot has fixed the frequency
      if (lp_start) begin
        lp_hold   <= lp_pilot_burst;
        lp_frozen <= 6'd0;
      end else if (lp_anchor) begin
        lp_hold   <= 1'b0;
        // before the first pilot the loop has only the uw line, which its own errors correct better
        lp_frozen <= (lp_faded && (lp_choice || !lp_first_pilot)) ? FREEZE_SYMBOLS : 6'd0;
      end
    end
  end

endmodule
