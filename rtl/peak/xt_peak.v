// Peak search
`include "xt_defs.vh"

module xt_peak #(
    parameter LOG2N_MAX   = `XT_LOG2N_MAX,
    parameter LOG2_BLOCKS = 7
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      flush,
    input  wire [     `XT_JOB_W-1:0] job,
    input  wire                      s_eng_valid,
    input  wire                      s_eng_first,
    input  wire                      s_eng_last,
    input  wire [ `XT_FR_DATA_W-1:0] s_eng_data0,
    input  wire [ `XT_FR_DATA_W-1:0] s_eng_data1,
    input  wire [`XT_FR_INDEX_W-1:0] s_eng_index,
    input  wire [    `XT_DESC_W-1:0] s_eng_desc,
    input  wire [  `XT_FR_EXP_W-1:0] s_eng_exp,
    output wire                      m_pk_valid,
    output wire [    `XT_DESC_W-1:0] m_pk_desc,
    output wire [              13:0] m_pk_pos0,
    output wire [              32:0] m_pk_val0,
    output wire                      m_pk_pass0,
    output wire [              13:0] m_pk_pos1,
    output wire [              32:0] m_pk_val1,
    output wire                      m_pk_pass1,
    output wire [              47:0] m_pk_sum,
    output wire [  `XT_FR_EXP_W-1:0] m_pk_exp
);

  // Frame sizes
  localparam INDEX_W = LOG2N_MAX;
  localparam POS_W = LOG2N_MAX + 1;
  localparam POS_OUT_W = `XT_LOG2N_MAX + 1;
  localparam [INDEX_W-1:0] INDEX_ONE = 1;
  localparam [POS_W-1:0] POS_ONE = 1;

  // Block tables, half of the blocks in each lane
  localparam BLOCKS = 1 << LOG2_BLOCKS;
  localparam BLK_W = LOG2_BLOCKS - 1;
  localparam LANE_BLOCKS = 1 << BLK_W;
  localparam OFF_W = POS_W - LOG2_BLOCKS;
  localparam [3:0] BLK_SHIFT_BASE = BLK_W;

  localparam VAL_W = 33;
  localparam SUM_W = 48;
  localparam THR_W = 16;
  localparam PROD_W = 64;
  localparam ENTRY_W = VAL_W + OFF_W;
  localparam SCAN_W = LOG2_BLOCKS;
  localparam [SCAN_W-1:0] SCAN_LAST = BLOCKS - 1;
  localparam [SCAN_W-1:0] SCAN_ONE = 1;
  localparam EXCL_W = 14;
  localparam WIN_W = EXCL_W + 2;
  localparam HALF_W = SUM_W / 2;

  // Finish sequence
  localparam [2:0] FIN_IDLE = 3'd0;
  localparam [2:0] FIN_WINDOW = 3'd1;
  localparam [2:0] FIN_SCAN = 3'd2;
  localparam [2:0] FIN_DRAIN = 3'd3;
  localparam [2:0] FIN_CMP = 3'd4;
  localparam [2:0] FIN_OUT = 3'd5;

  integer i;

  // Job fields
  wire [EXCL_W-1:0] job_excl = job[`XT_JOB_EXCL];
  wire [THR_W-1:0] job_thr = job[`XT_JOB_PEAK_THR];
  wire [`XT_JOB_W-1:0] unused_job = job;
  wire [`XT_FR_INDEX_W-1:0] unused_index = s_eng_index;

  // Frame acceptance
  wire is_y = (s_eng_desc[`XT_DESC_KIND] == `XT_KIND_Y);

  reg active_reg;
  reg active_next;
  reg parity_reg;
  reg parity_next;
  reg [3:0] log2n_reg;
  reg [3:0] log2n_next;
  reg [INDEX_W-1:0] count_reg;
  reg [INDEX_W-1:0] count_next;
  reg [`XT_DESC_W-1:0] desc_reg;
  reg [`XT_DESC_W-1:0] desc_next;
  reg [`XT_FR_EXP_W-1:0] exp_reg;
  reg [`XT_FR_EXP_W-1:0] exp_next;
  reg [EXCL_W-1:0] excl_reg;
  reg [EXCL_W-1:0] excl_next;
  reg [THR_W-1:0] thr_reg;
  reg [THR_W-1:0] thr_next;

  wire in_take = s_eng_valid && (s_eng_first ? is_y : active_reg);

  // Pipeline stage 0: input beat
  reg s0_valid_reg;
  reg s0_first_reg;
  reg s0_last_reg;
  reg s0_ok_reg;
  reg s0_par_reg;
  reg [3:0] s0_log2n_reg;
  reg [`XT_FR_DATA_W-1:0] s0_data0_reg;
  reg [`XT_FR_DATA_W-1:0] s0_data1_reg;
  reg [INDEX_W-1:0] s0_index_reg;

  // Pipeline stage 1: squares
  reg s1_valid_reg;
  reg s1_first_reg;
  reg s1_last_reg;
  reg s1_ok_reg;
  reg s1_par_reg;
  reg [3:0] s1_log2n_reg;
  reg [31:0] s1_re0_reg;
  reg [31:0] s1_im0_reg;
  reg [31:0] s1_re1_reg;
  reg [31:0] s1_im1_reg;
  reg [INDEX_W-1:0] s1_index_reg;

  // Pipeline stage 2: powers
  reg s2_valid_reg;
  reg s2_first_reg;
  reg s2_last_reg;
  reg s2_ok_reg;
  reg s2_par_reg;
  reg [3:0] s2_log2n_reg;
  reg [VAL_W-1:0] s2_pw0_reg;
  reg [VAL_W-1:0] s2_pw1_reg;
  reg [INDEX_W-1:0] s2_index_reg;

  // Pipeline stage 3: table read and lane pair
  reg s3_valid_reg;
  reg s3_first_reg;
  reg s3_last_reg;
  reg s3_ok_reg;
  reg s3_par_reg;
  reg [VAL_W-1:0] s3_pw0_reg;
  reg [VAL_W-1:0] s3_pw1_reg;
  reg [BLK_W-1:0] s3_blk_reg;
  reg [OFF_W-1:0] s3_off_reg;
  reg [ENTRY_W-1:0] s3_old0_reg;
  reg [ENTRY_W-1:0] s3_old1_reg;
  reg s3_oldv0_reg;
  reg s3_oldv1_reg;
  reg s3_hazard_reg;
  reg [VAL_W-1:0] s3_pair_val_reg;
  reg [POS_W-1:0] s3_pair_pos_reg;
  reg [VAL_W:0] s3_pair_sum_reg;

  // Block tables, one per lane and frame parity, used in turn
  // Each half is an array of its own, so every one stays under the size
  // that synthesis builds from flops.
  reg [ENTRY_W-1:0] table0_even_reg[0:LANE_BLOCKS-1];
  reg [ENTRY_W-1:0] table0_odd_reg[0:LANE_BLOCKS-1];
  reg [ENTRY_W-1:0] table1_even_reg[0:LANE_BLOCKS-1];
  reg [ENTRY_W-1:0] table1_odd_reg[0:LANE_BLOCKS-1];
  reg [BLOCKS-1:0] valid0_reg;
  reg [BLOCKS-1:0] valid1_reg;
  reg [ENTRY_W-1:0] last0_reg;
  reg [ENTRY_W-1:0] last1_reg;

  // Running frame figures
  reg [VAL_W-1:0] run_val_reg;
  reg [POS_W-1:0] run_pos_reg;
  reg [SUM_W-1:0] run_sum_reg;
  reg s4_done_reg;
  reg s4_ok_reg;
  reg s4_par_reg;

  // Figures of the frame whose last beat has arrived
  reg [3:0] done_log2n_reg;
  reg [`XT_DESC_W-1:0] done_desc_reg;
  reg [`XT_FR_EXP_W-1:0] done_exp_reg;
  reg [EXCL_W-1:0] done_excl_reg;
  reg [THR_W-1:0] done_thr_reg;

  // Finish registers
  reg [2:0] fin_state_reg;
  reg [2:0] fin_state_next;
  reg fin_parity_reg;
  reg [3:0] fin_log2n_reg;
  reg [`XT_DESC_W-1:0] fin_desc_reg;
  reg [`XT_FR_EXP_W-1:0] fin_exp_reg;
  reg [EXCL_W-1:0] fin_excl_reg;
  reg [THR_W-1:0] fin_thr_reg;
  reg [VAL_W-1:0] fin_val0_reg;
  reg [POS_W-1:0] fin_pos0_reg;
  reg [SUM_W-1:0] fin_sum_reg;
  reg [SCAN_W-1:0] win_lo_reg;
  reg [WIN_W-1:0] win_span_reg;
  reg win_all_reg;
  reg [SCAN_W-1:0] scan_reg;
  reg scan_valid_reg;
  reg scan_excl_reg;
  reg [ENTRY_W-1:0] scan_entry_reg;
  reg scan_entry_valid_reg;
  reg [SCAN_W-1:0] scan_block_reg;
  reg best_has_reg;
  reg [VAL_W-1:0] best_val_reg;
  reg [POS_W-1:0] best_pos_reg;
  reg [PROD_W-1:0] prod_reg;
  reg [4:0] mul_count_reg;
  reg mul_high_reg;
  reg [HALF_W:0] mul_low_reg;
  reg cmp_hi_gt0_reg;
  reg cmp_hi_eq0_reg;
  reg cmp_lo_ge0_reg;
  reg cmp_hi_gt1_reg;
  reg cmp_hi_eq1_reg;
  reg cmp_lo_ge1_reg;

  // Result registers
  reg out_valid_reg;
  reg [`XT_DESC_W-1:0] out_desc_reg;
  reg [POS_W-1:0] out_pos0_reg;
  reg [VAL_W-1:0] out_val0_reg;
  reg out_pass0_reg;
  reg [POS_W-1:0] out_pos1_reg;
  reg [VAL_W-1:0] out_val1_reg;
  reg out_pass1_reg;
  reg [SUM_W-1:0] out_sum_reg;
  reg [`XT_FR_EXP_W-1:0] out_exp_reg;

  // Frame state
  wire [INDEX_W-1:0] beats_m1 = (INDEX_ONE << log2n_reg) - INDEX_ONE;
  wire [3:0] log2n_in = s_eng_desc[`XT_DESC_LOG2N];

  always @(*) begin
    active_next = active_reg;
    parity_next = parity_reg;
    log2n_next = log2n_reg;
    count_next = count_reg;
    desc_next = desc_reg;
    exp_next = exp_reg;
    excl_next = excl_reg;
    thr_next = thr_reg;
    if (in_take) begin
      count_next = count_reg + INDEX_ONE;
      if (s_eng_first) begin
        active_next = 1'b1;
        parity_next = !parity_reg;
        log2n_next = log2n_in;
        count_next = INDEX_ONE;
        desc_next = s_eng_desc;
        exp_next = s_eng_exp;
        excl_next = job_excl;
        thr_next = job_thr;
      end
      if (s_eng_last) active_next = 1'b0;
    end
    if (flush) active_next = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      parity_reg <= 1'b0;
      log2n_reg <= 4'd10;
      count_reg <= {INDEX_W{1'b0}};
      desc_reg <= {`XT_DESC_W{1'b0}};
      exp_reg <= {`XT_FR_EXP_W{1'b0}};
      excl_reg <= {EXCL_W{1'b0}};
      thr_reg <= {THR_W{1'b0}};
    end else begin
      active_reg <= active_next;
      parity_reg <= parity_next;
      log2n_reg <= log2n_next;
      count_reg <= count_next;
      desc_reg <= desc_next;
      exp_reg <= exp_next;
      excl_reg <= excl_next;
      thr_reg <= thr_next;
    end
  end

  // Count the beats so that a short frame gives no result
  wire in_ok = !s_eng_first && (count_reg == beats_m1);
  wire in_parity = s_eng_first ? !parity_reg : parity_reg;
  wire [3:0] in_log2n = s_eng_first ? log2n_in : log2n_reg;

  // Stage 0
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s0_valid_reg <= 1'b0;
      s0_first_reg <= 1'b0;
      s0_last_reg <= 1'b0;
      s0_ok_reg <= 1'b0;
    end else begin
      s0_valid_reg <= in_take;
      s0_first_reg <= in_take && s_eng_first;
      s0_last_reg <= in_take && s_eng_last;
      s0_ok_reg <= in_ok;
    end
    s0_data0_reg <= s_eng_data0;
    s0_data1_reg <= s_eng_data1;
    s0_index_reg <= s_eng_index[INDEX_W-1:0];
    s0_par_reg   <= in_parity;
    s0_log2n_reg <= in_log2n;
  end

  // Stage 1: square every component
  wire signed [15:0] re0 = $signed(s0_data0_reg[31:16]);
  wire signed [15:0] im0 = $signed(s0_data0_reg[15:0]);
  wire signed [15:0] re1 = $signed(s0_data1_reg[31:16]);
  wire signed [15:0] im1 = $signed(s0_data1_reg[15:0]);
  wire signed [31:0] sq_re0 = re0 * re0;
  wire signed [31:0] sq_im0 = im0 * im0;
  wire signed [31:0] sq_re1 = re1 * re1;
  wire signed [31:0] sq_im1 = im1 * im1;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid_reg <= 1'b0;
      s1_first_reg <= 1'b0;
      s1_last_reg <= 1'b0;
      s1_ok_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s0_valid_reg;
      s1_first_reg <= s0_first_reg;
      s1_last_reg <= s0_last_reg;
      s1_ok_reg <= s0_ok_reg;
    end
    s1_re0_reg   <= $unsigned(sq_re0);
    s1_im0_reg   <= $unsigned(sq_im0);
    s1_re1_reg   <= $unsigned(sq_re1);
    s1_im1_reg   <= $unsigned(sq_im1);
    s1_index_reg <= s0_index_reg;
    s1_par_reg   <= s0_par_reg;
    s1_log2n_reg <= s0_log2n_reg;
  end

  // Stage 2: add the squares
  wire [VAL_W-1:0] pw0_sum = {1'b0, s1_re0_reg} + {1'b0, s1_im0_reg};
  wire [VAL_W-1:0] pw1_sum = {1'b0, s1_re1_reg} + {1'b0, s1_im1_reg};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s2_valid_reg <= 1'b0;
      s2_first_reg <= 1'b0;
      s2_last_reg <= 1'b0;
      s2_ok_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
      s2_first_reg <= s1_first_reg;
      s2_last_reg <= s1_last_reg;
      s2_ok_reg <= s1_ok_reg;
    end
    s2_pw0_reg   <= pw0_sum;
    s2_pw1_reg   <= pw1_sum;
    s2_index_reg <= s1_index_reg;
    s2_par_reg   <= s1_par_reg;
    s2_log2n_reg <= s1_log2n_reg;
  end

  // Stage 3: read both block tables
  wire [3:0] blk_shift = s2_log2n_reg - BLK_SHIFT_BASE;
  wire [INDEX_W-1:0] s2_blk_wide = s2_index_reg >> blk_shift;
  wire [BLK_W-1:0] s2_blk = s2_blk_wide[BLK_W-1:0];
  wire [INDEX_W-BLK_W-1:0] unused_blk = s2_blk_wide[INDEX_W-1:BLK_W];
  wire [INDEX_W-1:0] off_mask = (INDEX_ONE << blk_shift) - INDEX_ONE;
  wire [INDEX_W-1:0] s2_off_wide = s2_index_reg & off_mask;
  wire [INDEX_W-OFF_W-1:0] unused_off = s2_off_wide[INDEX_W-1:OFF_W];
  wire [SCAN_W-1:0] s2_addr = {s2_par_reg, s2_blk};
  wire [SCAN_W-1:0] s3_addr = {s3_par_reg, s3_blk_reg};
  wire [POS_W-1:0] n_pos = POS_ONE << s2_log2n_reg;
  wire [POS_W-1:0] s2_pos0 = {1'b0, s2_index_reg};
  wire s2_pick0 = (s2_pw0_reg >= s2_pw1_reg);

  // Sum the lane pair
  wire [VAL_W:0] pair_sum = {1'b0, s2_pw0_reg} + {1'b0, s2_pw1_reg};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s3_valid_reg <= 1'b0;
      s3_first_reg <= 1'b0;
      s3_last_reg <= 1'b0;
      s3_ok_reg <= 1'b0;
      s3_hazard_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
      s3_first_reg <= s2_first_reg;
      s3_last_reg <= s2_last_reg;
      s3_ok_reg <= s2_ok_reg;
      s3_hazard_reg <= s2_valid_reg && s3_valid_reg && (s2_blk == s3_blk_reg) && !s2_first_reg;
    end
    s3_pw0_reg <= s2_pw0_reg;
    s3_pw1_reg <= s2_pw1_reg;
    s3_blk_reg <= s2_blk;
    s3_par_reg <= s2_par_reg;
    s3_off_reg <= s2_off_wide[OFF_W-1:0];
    s3_old0_reg <= s2_par_reg ? table0_odd_reg[s2_blk] : table0_even_reg[s2_blk];
    s3_old1_reg <= s2_par_reg ? table1_odd_reg[s2_blk] : table1_even_reg[s2_blk];
    s3_oldv0_reg <= valid0_reg[s2_addr] && !s2_first_reg;
    s3_oldv1_reg <= valid1_reg[s2_addr] && !s2_first_reg;
    s3_pair_val_reg <= s2_pick0 ? s2_pw0_reg : s2_pw1_reg;
    s3_pair_pos_reg <= s2_pick0 ? s2_pos0 : (s2_pos0 | n_pos);
    s3_pair_sum_reg <= pair_sum;
  end

  // Stage 4: merge into the block maxima
  wire [ENTRY_W-1:0] cur0 = s3_hazard_reg ? last0_reg : s3_old0_reg;
  wire [ENTRY_W-1:0] cur1 = s3_hazard_reg ? last1_reg : s3_old1_reg;
  wire curv0 = s3_hazard_reg || s3_oldv0_reg;
  wire curv1 = s3_hazard_reg || s3_oldv1_reg;
  wire [ENTRY_W-1:0] cand0 = {s3_pw0_reg, s3_off_reg};
  wire [ENTRY_W-1:0] cand1 = {s3_pw1_reg, s3_off_reg};
  wire take0 = !curv0 || (s3_pw0_reg > cur0[ENTRY_W-1:OFF_W]) ||
      ((s3_pw0_reg == cur0[ENTRY_W-1:OFF_W]) && (s3_off_reg < cur0[OFF_W-1:0]));
  wire take1 = !curv1 || (s3_pw1_reg > cur1[ENTRY_W-1:OFF_W]) ||
      ((s3_pw1_reg == cur1[ENTRY_W-1:OFF_W]) && (s3_off_reg < cur1[OFF_W-1:0]));
  wire [ENTRY_W-1:0] new0 = take0 ? cand0 : cur0;
  wire [ENTRY_W-1:0] new1 = take1 ? cand1 : cur1;
  // Accumulate the frame sum
  wire [SUM_W-1:0] run_base = s3_first_reg ? {SUM_W{1'b0}} : run_sum_reg;
  wire [SUM_W-1:0] run_addend = {{(SUM_W - VAL_W - 1) {1'b0}}, s3_pair_sum_reg};
  wire [SUM_W-1:0] run_sum_next = run_base + run_addend;

  wire run_take = s3_first_reg || (s3_pair_val_reg > run_val_reg) ||
      ((s3_pair_val_reg == run_val_reg) && (s3_pair_pos_reg < run_pos_reg));

  always @(posedge clk) begin
    if (s3_valid_reg) begin
      if (s3_par_reg) begin
        table0_odd_reg[s3_blk_reg] <= new0;
        table1_odd_reg[s3_blk_reg] <= new1;
      end else begin
        table0_even_reg[s3_blk_reg] <= new0;
        table1_even_reg[s3_blk_reg] <= new1;
      end
      last0_reg <= new0;
      last1_reg <= new1;
      if (run_take) begin
        run_val_reg <= s3_pair_val_reg;
        run_pos_reg <= s3_pair_pos_reg;
      end
      run_sum_reg <= run_sum_next;
    end
  end

  // Clear the table half of a new frame one cycle before its first read
  always @(posedge clk) begin
    if (!rst_n) begin
      valid0_reg <= {BLOCKS{1'b0}};
      valid1_reg <= {BLOCKS{1'b0}};
    end else begin
      if (s3_valid_reg) begin
        valid0_reg[s3_addr] <= 1'b1;
        valid1_reg[s3_addr] <= 1'b1;
      end
      if (s2_valid_reg && s2_first_reg) begin
        for (i = 0; i < LANE_BLOCKS; i = i + 1) begin
          valid0_reg[{s2_par_reg, i[BLK_W-1:0]}] <= 1'b0;
          valid1_reg[{s2_par_reg, i[BLK_W-1:0]}] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s4_done_reg <= 1'b0;
      s4_ok_reg   <= 1'b0;
    end else begin
      s4_done_reg <= s3_valid_reg && s3_last_reg;
      s4_ok_reg   <= s3_ok_reg;
    end
    s4_par_reg <= s3_par_reg;
  end

  // Keep the figures of a finished frame while the next one starts
  always @(posedge clk) begin
    if (in_take && s_eng_last) begin
      done_log2n_reg <= log2n_reg;
      done_desc_reg  <= desc_reg;
      done_exp_reg   <= exp_reg;
      done_excl_reg  <= excl_reg;
      done_thr_reg   <= thr_reg;
    end
  end

  // Exclusion window in blocks
  wire [3:0] fin_shift = fin_log2n_reg - BLK_SHIFT_BASE;
  wire [WIN_W-1:0] win_pos0 = {{(WIN_W - POS_W) {1'b0}}, fin_pos0_reg};
  wire [WIN_W-1:0] win_excl = {{(WIN_W - EXCL_W) {1'b0}}, fin_excl_reg};
  wire signed [WIN_W-1:0] win_lo_pos = $signed(win_pos0) - $signed(win_excl);
  wire [WIN_W-1:0] win_hi_pos = win_pos0 + win_excl;
  wire signed [WIN_W-1:0] win_lo_blk = win_lo_pos >>> fin_shift;
  wire signed [WIN_W-1:0] win_hi_blk = $signed(win_hi_pos >> fin_shift);
  wire signed [WIN_W-1:0] win_span = win_hi_blk - win_lo_blk;

  // Block scan
  wire scan_lane = scan_reg[SCAN_W-1];
  wire [BLK_W-1:0] scan_blk = scan_reg[BLK_W-1:0];
  wire [SCAN_W-1:0] scan_addr = {fin_parity_reg, scan_blk};
  wire [ENTRY_W-1:0] scan_read0 = fin_parity_reg ? table0_odd_reg[scan_blk] : table0_even_reg[scan_blk];
  wire [ENTRY_W-1:0] scan_read1 = fin_parity_reg ? table1_odd_reg[scan_blk] : table1_even_reg[scan_blk];
  wire [ENTRY_W-1:0] scan_read = scan_lane ? scan_read1 : scan_read0;
  wire scan_read_valid = scan_lane ? valid1_reg[scan_addr] : valid0_reg[scan_addr];
  wire [SCAN_W-1:0] scan_dist = scan_reg - win_lo_reg;
  wire scan_excl = win_all_reg || ({{(WIN_W - SCAN_W) {1'b0}}, scan_dist} <= win_span_reg);
  wire [POS_W-1:0] scan_base = {{(POS_W - SCAN_W) {1'b0}}, scan_block_reg} << fin_shift;
  wire [POS_W-1:0] scan_pos = scan_base | {{(POS_W - OFF_W) {1'b0}}, scan_entry_reg[OFF_W-1:0]};
  wire [VAL_W-1:0] scan_val = scan_entry_reg[ENTRY_W-1:OFF_W];
  wire scan_take = scan_valid_reg && scan_entry_valid_reg && !scan_excl_reg &&
      (!best_has_reg || (scan_val > best_val_reg) ||
       ((scan_val == best_val_reg) && (scan_pos < best_pos_reg)));

  // Threshold product by shift and add
  // Each step adds the low half in one cycle and the high half with its
  // carry in the next, to keep a 49-bit carry chain out of one cycle.
  wire [SUM_W-1:0] mul_addend = fin_thr_reg[0] ? fin_sum_reg : {SUM_W{1'b0}};
  wire [HALF_W:0] mul_low_sum = {1'b0, prod_reg[THR_W+HALF_W-1:THR_W]} +
      {1'b0, mul_addend[HALF_W-1:0]};
  wire [HALF_W:0] mul_high_sum = {1'b0, prod_reg[PROD_W-1:THR_W+HALF_W]} +
      {1'b0, mul_addend[SUM_W-1:HALF_W]} + {{HALF_W{1'b0}}, mul_low_reg[HALF_W]};
  wire [SUM_W:0] mul_upper = {mul_high_sum, mul_low_reg[HALF_W-1:0]};
  wire [PROD_W-1:0] mul_shifted = {mul_upper, prod_reg[THR_W-1:1]};

  // Peak sides of the threshold test
  wire [4:0] lhs_shift = {1'b0, fin_log2n_reg} + 5'd9;
  wire [PROD_W-1:0] lhs0 = {{(PROD_W - VAL_W) {1'b0}}, fin_val0_reg} << lhs_shift;
  wire [PROD_W-1:0] lhs1 = {{(PROD_W - VAL_W) {1'b0}}, best_val_reg} << lhs_shift;

  always @(*) begin
    fin_state_next = fin_state_reg;
    case (fin_state_reg)
      FIN_IDLE: if (s4_done_reg && s4_ok_reg) fin_state_next = FIN_WINDOW;
      FIN_WINDOW: fin_state_next = FIN_SCAN;
      FIN_SCAN: if (scan_reg == SCAN_LAST) fin_state_next = FIN_DRAIN;
      FIN_DRAIN: if (!scan_valid_reg && (mul_count_reg == 5'd0)) fin_state_next = FIN_CMP;
      FIN_CMP: fin_state_next = FIN_OUT;
      FIN_OUT: fin_state_next = FIN_IDLE;
      default: fin_state_next = FIN_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      fin_state_reg  <= FIN_IDLE;
      scan_valid_reg <= 1'b0;
      out_valid_reg  <= 1'b0;
    end else begin
      fin_state_reg  <= fin_state_next;
      scan_valid_reg <= (fin_state_reg == FIN_SCAN);
      out_valid_reg  <= (fin_state_reg == FIN_OUT);
    end
  end

  // Capture the frame figures and run the finish steps
  always @(posedge clk) begin
    if (fin_state_reg == FIN_IDLE && s4_done_reg) begin
      fin_parity_reg <= s4_par_reg;
      fin_log2n_reg <= done_log2n_reg;
      fin_desc_reg <= done_desc_reg;
      fin_exp_reg <= done_exp_reg;
      fin_excl_reg <= done_excl_reg;
      fin_thr_reg <= done_thr_reg;
      fin_val0_reg <= run_val_reg;
      fin_pos0_reg <= run_pos_reg;
      fin_sum_reg <= run_sum_reg;
      prod_reg <= {PROD_W{1'b0}};
      mul_count_reg <= 5'd16;
      mul_high_reg <= 1'b0;
      best_has_reg <= 1'b0;
      best_val_reg <= {VAL_W{1'b0}};
      best_pos_reg <= {POS_W{1'b0}};
    end
    if (fin_state_reg == FIN_WINDOW) begin
      win_lo_reg <= win_lo_blk[SCAN_W-1:0];
      win_span_reg <= $unsigned(win_span);
      win_all_reg <= (win_span >= $signed({{(WIN_W - SCAN_W) {1'b0}}, SCAN_LAST}));
      scan_reg <= {SCAN_W{1'b0}};
    end
    if (fin_state_reg == FIN_SCAN) scan_reg <= scan_reg + SCAN_ONE;
    scan_entry_reg <= scan_read;
    scan_entry_valid_reg <= scan_read_valid;
    scan_excl_reg <= scan_excl;
    scan_block_reg <= scan_reg;
    if (scan_take) begin
      best_has_reg <= 1'b1;
      best_val_reg <= scan_val;
      best_pos_reg <= scan_pos;
    end
    if (fin_state_reg != FIN_IDLE && mul_count_reg != 5'd0) begin
      mul_high_reg <= !mul_high_reg;
      if (!mul_high_reg) begin
        mul_low_reg <= mul_low_sum;
      end else begin
        prod_reg <= mul_shifted;
        fin_thr_reg <= fin_thr_reg >> 1;
        mul_count_reg <= mul_count_reg - 5'd1;
      end
    end
    if (fin_state_reg == FIN_CMP) begin
      cmp_hi_gt0_reg <= lhs0[63:32] > prod_reg[63:32];
      cmp_hi_eq0_reg <= lhs0[63:32] == prod_reg[63:32];
      cmp_lo_ge0_reg <= lhs0[31:0] >= prod_reg[31:0];
      cmp_hi_gt1_reg <= lhs1[63:32] > prod_reg[63:32];
      cmp_hi_eq1_reg <= lhs1[63:32] == prod_reg[63:32];
      cmp_lo_ge1_reg <= lhs1[31:0] >= prod_reg[31:0];
    end
  end

  // Result
  always @(posedge clk) begin
    if (fin_state_reg == FIN_OUT) begin
      out_desc_reg  <= fin_desc_reg;
      out_pos0_reg  <= fin_pos0_reg;
      out_val0_reg  <= fin_val0_reg;
      out_pass0_reg <= cmp_hi_gt0_reg || (cmp_hi_eq0_reg && cmp_lo_ge0_reg);
      out_pos1_reg  <= best_pos_reg;
      out_val1_reg  <= best_val_reg;
      out_pass1_reg <= best_has_reg && (cmp_hi_gt1_reg || (cmp_hi_eq1_reg && cmp_lo_ge1_reg));
      out_sum_reg   <= fin_sum_reg;
      out_exp_reg   <= fin_exp_reg;
    end
  end

  assign m_pk_valid = out_valid_reg;
  assign m_pk_desc  = out_desc_reg;
  assign m_pk_val0  = out_val0_reg;
  assign m_pk_pass0 = out_pass0_reg;
  assign m_pk_val1  = out_val1_reg;
  assign m_pk_pass1 = out_pass1_reg;
  assign m_pk_sum   = out_sum_reg;
  assign m_pk_exp   = out_exp_reg;

  // Widen the positions of a shorter frame to the port
  generate
    if (POS_W < POS_OUT_W) begin : g_pos_pad
      assign m_pk_pos0 = {{(POS_OUT_W - POS_W) {1'b0}}, out_pos0_reg};
      assign m_pk_pos1 = {{(POS_OUT_W - POS_W) {1'b0}}, out_pos1_reg};
    end else begin : g_pos_full
      assign m_pk_pos0 = out_pos0_reg;
      assign m_pk_pos1 = out_pos1_reg;
    end
  endgenerate

endmodule
