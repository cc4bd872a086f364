// xt shared definitions
`ifndef XT_DEFS_VH
`define XT_DEFS_VH

// Links and slots
`define XT_LINKS          8
`define XT_LINK_W         3

// Sample stream
`define XT_SAMPLE_W       8
`define XT_SAMPLE_TDATA_W 16
`define XT_SAMPLE_TUSER_W 4
`define XT_TUSER_LINK     2:0
`define XT_TUSER_ACTIVE   3
`define XT_QSAMPLE_W      4
`define XT_TIME_W         48

// Run-time ranges
`define XT_LOG2N_MIN      10
`define XT_LOG2N_MAX      13
`define XT_LOG2N_W        4
`define XT_F_MIN          1
`define XT_F_MAX          32
`define XT_F_W            6
`define XT_LOG2K_W        2
`define XT_LOG2K_MAX      2
`define XT_NTH_W          3
`define XT_LOG2NK_MAX     14
`define XT_LOG2P_W        2
`define XT_LOG2P_MAX      2
`define XT_LOG2KP_MAX     2
`define XT_LOG2NKP_MAX    14
`define XT_FFT_LOG2_MIN   8
`define XT_FFT_LOG2_MAX   14
`define XT_FFT_LOG2_W     4

// Code configuration
`define XT_DEG_MIN        5
`define XT_DEG_MAX        25
`define XT_CODE_W         25
`define XT_DEG_W          5
`define XT_PHASE_FRAC_W   8

// code_cfg bus: {length, init, degree, taps}
`define XT_CODE_CFG_W     80
`define XT_CODE_TAPS      24:0
`define XT_CODE_DEGREE    29:25
`define XT_CODE_INIT      54:30
`define XT_CODE_LENGTH    79:55

// Jump engine clients
`define XT_JUMP_CLIENTS   3
`define XT_JUMP_TRK       0
`define XT_JUMP_VERIFY    1
`define XT_JUMP_FOLD      2
`define XT_JUMP_LATENCY   64

// Frame stream
`define XT_FR_DATA_W      32
`define XT_FR_COMP_W      16
`define XT_FR_EXP_W       8
`define XT_FR_INDEX_W     13
`define XT_GO_LATENCY     16

// Frame kinds
`define XT_KIND_W         2
`define XT_KIND_X         2'd0
`define XT_KIND_H         2'd1
`define XT_KIND_Y         2'd2
`define XT_KIND_E         2'd3

// Frame descriptor fields
`define XT_DESC_W         128
`define XT_DESC_KIND      1:0
`define XT_DESC_CHAN      2
`define XT_DESC_PHASE     4:3
`define XT_DESC_LOG2N     8:5
`define XT_DESC_LOG2K     10:9
`define XT_DESC_INVERSE   11
`define XT_DESC_STEP      27:12
`define XT_DESC_BIN       35:28
`define XT_DESC_WBASE     51:36
`define XT_DESC_HBASE     67:52
`define XT_DESC_CODE_BASE 92:68
`define XT_DESC_FCW       124:93
`define XT_DESC_TAG       127:125

// Excision frame number, the low bits of the step (frames 0 to 2P)
`define XT_DESC_FRAME     15:12
`define XT_EXC_FRAME_W    4

// Window of an X frame, in the replica base field that X frames leave at 0
`define XT_DESC_WINDOW    53:52

// Code-Doppler drift rate of an X frame, in the code base field that X frames leave at 0
`define XT_DESC_EPS       90:68
`define XT_EPS_W          23
`define XT_EPS_LIMIT      21'd1048576
`define XT_CDC_OFFSET_W   40
`define XT_CDC_ROUND      40'd33554432
`define XT_CDC_MU_W       6

// Shared memory
`define XT_BANKS          28
`define XT_LANE_BANKS     14
`define XT_BANK_DEPTH     4096
`define XT_BANK_AW        12
`define XT_BANK_IDX_W     5
`define XT_WORD_W         32
`define XT_LANE_AW        16
`define XT_MEM_AW         17
`define XT_MEM_RD_LATENCY 3
`define XT_LANE_WORDS     57344

// Buffer regions, lane word addresses
`define XT_CAPTURE_BASE   16'h0000
`define XT_SPECTRA_BASE   16'h2000
`define XT_SPECTRA_WORDS  32768
`define XT_REPLICA_BASE   16'hA000
`define XT_REPLICA_TOP    17'h0E000

// Memory ports (bank owner codes)
`define XT_PORT_W         3
`define XT_PORT_NONE      3'd0
`define XT_PORT_INGRESS   3'd1
`define XT_PORT_WIPE      3'd2
`define XT_PORT_ENGINE    3'd3
`define XT_PORT_PRODUCT   3'd4
`define XT_PORT_TRACKER   3'd5

// Memory channels (one address each)
`define XT_MEM_CHANNELS   16
`define XT_CH_INGRESS     0
`define XT_CH_WIPE0       1
`define XT_CH_WIPE1       2
`define XT_CH_ENGINE0     3
`define XT_CH_ENGINE1     4
`define XT_CH_PRODUCT0    5
`define XT_CH_TRACKER     15

// Job fields (job bus from the registers to the sequencer)
`define XT_JOB_W          352
`define XT_JOB_LINK       2:0
`define XT_JOB_LOG2N      6:3
`define XT_JOB_F          12:7
`define XT_JOB_LOG2K      14:13
`define XT_JOB_NTH        17:15
`define XT_JOB_HANDOFF    18
`define XT_JOB_STEP       43:19
`define XT_JOB_WIN_START  68:44
`define XT_JOB_WIN_SPAN   93:69
`define XT_JOB_REF_TIME   141:94
`define XT_JOB_CENTER_FCW 173:142
`define XT_JOB_STEP_FCW   205:174
`define XT_JOB_BINS       213:206
`define XT_JOB_EXCL       227:214
`define XT_JOB_PEAK_THR   243:228
`define XT_JOB_CONF_THR   275:244
`define XT_JOB_BUDGET     307:276
`define XT_JOB_EXCISE     308
`define XT_JOB_EXC_THR    316:309
`define XT_JOB_LOG2P      318:317
`define XT_JOB_CDC        319
`define XT_JOB_AID        351:320
`define XT_AID_W          32

// Job rejection reasons
`define XT_REASON_W           5
`define XT_REASON_NONE        5'd0
`define XT_REASON_LOG2N       5'd1
`define XT_REASON_F           5'd2
`define XT_REASON_K           5'd3
`define XT_REASON_NTH         5'd4
`define XT_REASON_COVERAGE    5'd5
`define XT_REASON_STEP_ZERO   5'd6
`define XT_REASON_STEP_LARGE  5'd7
`define XT_REASON_THRESHOLD   5'd8
`define XT_REASON_LINK_BUSY   5'd9
`define XT_REASON_BINS        5'd10
`define XT_REASON_SPAN        5'd11
`define XT_REASON_CODE        5'd12
`define XT_REASON_EXCL        5'd13
`define XT_REASON_TRACKED     5'd14
`define XT_REASON_PULL_IN     5'd15
`define XT_REASON_EXC_THR     5'd16
`define XT_REASON_FOLD        5'd17
`define XT_REASON_FOLD_NTH    5'd18
`define XT_REASON_FOLD_COVER  5'd19
`define XT_REASON_FOLD_EXCISE 5'd20
`define XT_REASON_CDC_LIMIT   5'd21

// Job states
`define XT_JSTATE_W           3
`define XT_JSTATE_IDLE        3'd0
`define XT_JSTATE_QUEUED      3'd1
`define XT_JSTATE_ACTIVE      3'd2
`define XT_JSTATE_DETECTED    3'd3
`define XT_JSTATE_NOT_FOUND   3'd4
`define XT_JSTATE_ABORTED     3'd5
`define XT_JSTATE_ERROR       3'd6
`define XT_JSTATE_REJECTED    3'd7

// Acquisition result bus
`define XT_RES_W          256
`define XT_RES_LINK       2:0
`define XT_RES_STATE      5:3
`define XT_RES_NS         8:6
`define XT_RES_SEGMENT    16:9
`define XT_RES_BIN        24:17
`define XT_RES_FCW        56:25
`define XT_RES_CHIPS      81:57
`define XT_RES_FRAC       89:82
`define XT_RES_TIME       137:90
`define XT_RES_CYCLES     169:138
`define XT_RES_METRIC     201:170
`define XT_RES_REASON     205:202
`define XT_RES_EXC_ON     206
`define XT_RES_EXC_SHIFT  211:207
`define XT_RES_EXC_ZEROED 226:212
`define XT_RES_REASON_HI  227
`define XT_RES_RSVD       255:228

// Interrupt sources
`define XT_IRQ_W              9
`define XT_IRQ_ACQ_DONE       0
`define XT_IRQ_NOT_FOUND      1
`define XT_IRQ_ABORTED        2
`define XT_IRQ_REJECTED       3
`define XT_IRQ_LOCK_LOST      4
`define XT_IRQ_RECORD_DROP    5
`define XT_IRQ_BANK_ERROR     6
`define XT_IRQ_CAPTURE_DROP   7
`define XT_IRQ_TRK_DROP       8

// Records
`define XT_REC_W          64
`define XT_REC_ACQ        8'h41
`define XT_REC_BEATS      4

// Excision
`define XT_EXC_THR_W      8
`define XT_EXC_THR_MIN    8'h40
`define XT_EXC_SHIFT_W    5
`define XT_EXC_COUNT_W    15

// Tracking
`define XT_TRK_FIFO_DEPTH 58
`define XT_TRK_LIVE_ENTRIES 2
`define XT_TRK_HO_ENTRIES 1
`define XT_TRK_LOOP_LATENCY 512
`define XT_TRK_LOOP_STEP_W 6
`define XT_TRK_PROP_LATENCY 96
`define XT_TRK_LOG2T_MIN  10
`define XT_TRK_LOG2TP_MIN 8
`define XT_TRK_GEN_W      4
`define XT_TRK_SKIP_W     8
`define XT_TRK_LOG2T_MAX  15
`define XT_TRK_ACC_W      48
`define XT_TRK_MEAN_W     32
`define XT_TRK_RATE_W     34
`define XT_TRK_COUNT_W    17
`define XT_TRK_REP_ONE    4096
`define XT_TRK_WEIGHT_W   12
`define XT_TRK_STEP_W     16
`define XT_TRK_BLOCK_PAIRS 16
`define XT_TRK_SLOTS_MAX  15

// Link tracking states
`define XT_TSTATE_W       3
`define XT_TSTATE_OFF     3'd0
`define XT_TSTATE_HANDOFF 3'd1
`define XT_TSTATE_PULL    3'd2
`define XT_TSTATE_TRACK   3'd3
`define XT_TSTATE_LOST    3'd4

// Link context
`define XT_CTX_W          466
`define XT_CTX_CHIP         24:0
`define XT_CTX_FRAC         56:25
`define XT_CTX_CPHASE       88:57
`define XT_CTX_TIME         136:89
`define XT_CTX_PLL_INT      168:137
`define XT_CTX_FREQ         200:169
`define XT_CTX_ANGLE        216:201
`define XT_CTX_ANGLE_VALID  217
`define XT_CTX_SLOTS        221:218
`define XT_CTX_GATE         222
`define XT_CTX_SCHED        226:223
`define XT_CTX_SIG          262:227
`define XT_CTX_DEV          298:263
`define XT_CTX_SIG_VALID    299
`define XT_CTX_CN0          315:300
`define XT_CTX_CLOCK        316
`define XT_CTX_CCOUNT       324:317
`define XT_CTX_KLOCK        325
`define XT_CTX_KCOUNT       333:326
`define XT_CTX_COARSE       334
`define XT_CTX_STATE        337:335
`define XT_CTX_CFG          417:338
`define XT_CTX_LOG2K        419:418
`define XT_CTX_RATE0        453:420
`define XT_CTX_GEN          457:454
`define XT_CTX_SKIPPED      465:458

// Handoff command
`define XT_HO_W           204
`define XT_HO_LINK         2:0
`define XT_HO_LOG2N        6:3
`define XT_HO_LOG2K        8:7
`define XT_HO_CHIPS        33:9
`define XT_HO_FRAC         41:34
`define XT_HO_FCW          73:42
`define XT_HO_TIME         121:74
`define XT_HO_CFG          201:122
`define XT_HO_LOG2P        203:202

// Committed tracking settings of one link
`define XT_TRK_CFG_W      164
`define XT_TCFG_LOG2T        3:0
`define XT_TCFG_LOG2TP       7:4
`define XT_TRK_PERIODS_W     8
`define XT_TCFG_KD           11:8
`define XT_TCFG_KP           15:12
`define XT_TCFG_KI           19:16
`define XT_TCFG_KF           23:20
`define XT_TCFG_AID          55:24
`define XT_TCFG_PLL_THR      71:56
`define XT_TCFG_CN0_THR      87:72
`define XT_TCFG_LOCK_COUNT   95:88
`define XT_TCFG_MIN_SHIFT    99:96
`define XT_TCFG_KF_LIVE      103:100
`define XT_TCFG_KS           107:104
`define XT_TCFG_FREQ_THR     131:108
`define XT_TCFG_GAIN_RUN     135:132
`define XT_TCFG_LOSE_RUN     139:136
`define XT_TCFG_N_MIN        143:140
`define XT_TCFG_N_FLOOR      147:144
`define XT_TCFG_CN0_PULL     163:148

// Tracking status of one link
`define XT_TRK_STATUS_W   27
`define XT_TST_CLOCK        0
`define XT_TST_KLOCK        1
`define XT_TST_COARSE       2
`define XT_TST_CN0          18:3
`define XT_TST_SKIPPED      26:19

// Lane dump
`define XT_DUMP_W         441
`define XT_DUMP_LINK         2:0
`define XT_DUMP_LANE         3
`define XT_DUMP_FULL         4
`define XT_DUMP_LAST         5
`define XT_DUMP_COUNT        22:6
`define XT_DUMP_LOG2T        26:23
`define XT_DUMP_EI           58:27
`define XT_DUMP_EQ           90:59
`define XT_DUMP_PI           122:91
`define XT_DUMP_PQ           154:123
`define XT_DUMP_LI           186:155
`define XT_DUMP_LQ           218:187
`define XT_DUMP_CHIP         243:219
`define XT_DUMP_FRAC         275:244
`define XT_DUMP_CPHASE       307:276
`define XT_DUMP_TIME         355:308
`define XT_DUMP_GEN          359:356
`define XT_DUMP_FIRST        360
`define XT_DUMP_FCW_USED     392:361
`define XT_DUMP_FCW_BEFORE   424:393
`define XT_DUMP_STEP         440:425

// Loop answer to a lane
`define XT_UPD_W          89
`define XT_UPD_LINK         2:0
`define XT_UPD_RATE         36:3
`define XT_UPD_FCW          68:37
`define XT_UPD_LOG2T        72:69
`define XT_UPD_STEP         88:73

// Measurement record
`define XT_REC_TRK        8'h54
`endif
