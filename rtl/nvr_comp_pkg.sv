// Compensator operation codes, schedule and saturation helpers
package nvr_comp_pkg;

  import nvr_pkg::*;

  // Products of one update, in issue order
  typedef enum logic [2:0] {
    OP_B0 = 3'd0,
    OP_B1 = 3'd1,
    OP_B2 = 3'd2,
    OP_B3 = 3'd3,
    OP_A2 = 3'd4,
    OP_A3 = 3'd5,
    OP_A1 = 3'd6
  } mac_op_e;

  // History registers that a rescale writes back
  typedef enum logic [2:0] {
    RESCALE_ERROR1  = 3'd0,
    RESCALE_ERROR2  = 3'd1,
    RESCALE_Y1      = 3'd2,
    RESCALE_Y2      = 3'd3,
    RESCALE_HISTORY = 3'd4
  } rescale_dest_e;

  // Error normalization gain, unsigned Q4.12, and the normalized error, signed with 8 fraction bits
  localparam int GAIN_W = 16;
  localparam int GAIN_FRAC = 12;
  localparam int GAIN_ONE = 1 << GAIN_FRAC;
  localparam int NORM_W = 24;
  localparam int NORM_FRAC = 8;

  // History rescale at a change of gain, ratio in unsigned Q4.12
  localparam int RATIO_W = 16;
  localparam int RATIO_FRAC = 12;

  // Duty average, a duty times 1024, and its level in Q1.30
  localparam int AVERAGE_FRAC = 10;
  localparam int AVERAGE_W = DUTY_W + AVERAGE_FRAC;
  localparam int AVERAGE_SHIFT = 8;
  localparam int LEVEL_SHIFT = DUTY_SHIFT - AVERAGE_FRAC;

  // Largest error magnitude, in codes, of a run sample that sets the duty average's record of a
  // load
  localparam int RECORD_ERROR = 16;

  // Schedule in update steps. Step 0 is the first own slot after the start cycle, one cycle after
  // a start in the other rail's slot and two after one in an own slot. The output error of the
  // first normalization pass is ready at step 2, the b0 issue, or one cycle earlier, and the
  // history error of the second pass one cycle after it.
  localparam int STEP_W = 4;
  localparam int MAC_LATENCY = 5;
  localparam int GAIN_STAGES = 3;
  localparam int OWN_START_LEAD = 2;
  localparam int OTHER_START_LEAD = 1;
  localparam int FIRST_ISSUE_STEP = 2;
  localparam int LAST_ISSUE_STEP = FIRST_ISSUE_STEP + 12;
  localparam int DUTY_STEP = FIRST_ISSUE_STEP + 11;
  localparam int PARTIAL_STEP = FIRST_ISSUE_STEP + 19;

  // Worst bounds counted from the update start and from the sample hand-over
  localparam int START_DUTY_BOUND = DUTY_STEP + OWN_START_LEAD;
  localparam int START_PARTIAL_BOUND = PARTIAL_STEP + OWN_START_LEAD;
  localparam int START_ISSUE_BOUND = LAST_ISSUE_STEP + OWN_START_LEAD;
  localparam int SAMPLE_DUTY_BOUND = 30;

  // Boost beyond this magnitude always ends at a duty limit
  localparam int BOOST_W = DUTY_W + 2;
  localparam int BOOST_LIMIT = (1 << (DUTY_W + 1)) - 1;

  // A sample with the settings that its duty is computed with
  typedef struct packed {
    logic signed [ERR_W-1:0]  error;
    logic [GAIN_W-1:0]        gain;
    logic [COUNT_W-1:0]       count;
    logic [VCODE_W-1:0]       vsample;
    logic [VIN_GAIN_W-1:0]    vin_gain;
    logic                     valley;
    logic                     soft_start;
    logic [DUTY_W-1:0]        duty_min;
    logic [DUTY_W-1:0]        duty_max;
    logic                     boost_enable;
    logic [BOOST_THR_W-1:0]   boost_threshold;
    logic [BOOST_SHIFT_W-1:0] boost_shift;
  } comp_sample_t;

  localparam int COEF_INDEX_W = $clog2(NUM_COEFS);

  function automatic logic [COEF_INDEX_W-1:0] coef_index(input mac_op_e op);
    case (op)
      OP_B0:   coef_index = COEF_INDEX_W'(COEF_B0);
      OP_B1:   coef_index = COEF_INDEX_W'(COEF_B1);
      OP_B2:   coef_index = COEF_INDEX_W'(COEF_B2);
      OP_B3:   coef_index = COEF_INDEX_W'(COEF_B3);
      OP_A2:   coef_index = COEF_INDEX_W'(COEF_A2);
      OP_A3:   coef_index = COEF_INDEX_W'(COEF_A3);
      OP_A1:   coef_index = COEF_INDEX_W'(COEF_A1);
      default: coef_index = COEF_INDEX_W'(COEF_B0);
    endcase
  endfunction

  // Overflow shows as a difference between the two top bits
  function automatic logic signed [ACC_W-1:0] sat_acc(input logic signed [ACC_W:0] value);
    if (value[ACC_W] != value[ACC_W-1]) begin
      sat_acc = {value[ACC_W], {(ACC_W - 1) {!value[ACC_W]}}};
    end else begin
      sat_acc = value[ACC_W-1:0];
    end
  endfunction

  function automatic logic signed [ACC_W-1:0] sat_add(input logic signed [ACC_W-1:0] left,
                                                      input logic signed [ACC_W-1:0] right);
    logic signed [ACC_W:0] sum;
    sum = $signed({left[ACC_W-1], left}) + $signed({right[ACC_W-1], right});
    sat_add = sat_acc(sum);
  endfunction

endpackage
