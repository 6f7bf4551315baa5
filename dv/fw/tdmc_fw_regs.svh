// ============================================================================
// tdmc_fw_regs.svh : register offsets taken from doc/registers.csv
// ============================================================================

// Offsets
localparam int REG_ID             = 'h000;
localparam int REG_CTRL           = 'h004;
localparam int REG_STATUS         = 'h008;
localparam int REG_INIT_CMD       = 'h00C;
localparam int REG_MR_CMD         = 'h010;
localparam int REG_RANK_OFFLINE   = 'h014;
localparam int REG_INT_STATUS     = 'h018;
localparam int REG_INT_ENABLE     = 'h01C;
localparam int REG_TIM_LAT        = 'h040;
localparam int REG_TIM_ACT        = 'h044;
localparam int REG_TIM_CAS        = 'h048;
localparam int REG_TIM_RRD        = 'h04C;
localparam int REG_TIM_TURN       = 'h050;
localparam int REG_TIM_PWR        = 'h054;
localparam int REG_TIM_RFC        = 'h058;
localparam int REG_TIM_XS         = 'h05C;
localparam int REG_TIM_ZQ         = 'h060;
localparam int REG_TIM_ZQINIT     = 'h064;
localparam int REG_TIM_REFI       = 'h068;
localparam int REG_TIM_CKSR       = 'h06C;
localparam int REG_GEOM           = 'h080;
localparam int REG_MAP_RANK_BG    = 'h084;
localparam int REG_MAP_BA         = 'h088;
localparam int REG_MAP_ROW        = 'h08C;
localparam int REG_MAP_COL        = 'h0A0;
localparam int REG_DFI_LAT        = 'h0C0;
localparam int REG_DFI_ODT        = 'h0C4;
localparam int REG_DFI_UPD        = 'h0C8;
localparam int REG_DFI_CTRLUPD    = 'h0CC;
localparam int REG_PHYMSTR_MAX    = 'h0D0;
localparam int REG_PHYMSTR_RESP   = 'h0D4;
localparam int REG_SCHED_ROW      = 'h0FC;
localparam int REG_SCHED_WM       = 'h100;
localparam int REG_SCHED_AGE      = 'h104;
localparam int REG_QOS_MAP        = 'h108;
localparam int REG_SCHED_BATCH    = 'h10C;
localparam int REG_PORT_RATE      = 'h110;
localparam int REG_PORT_QUOTA     = 'h114;
localparam int REG_PORT_STRIDE    = 8;
localparam int REG_PORT_WQUOTA    = 'h130;
localparam int REG_PORT_WQUOTA_STRIDE = 4;
localparam int REG_REF_CTRL       = 'h140;
localparam int REG_ZQ_INTERVAL    = 'h144;
localparam int REG_PD_IDLE        = 'h148;
localparam int REG_SR_IDLE        = 'h14C;
localparam int REG_ZQ_LIMIT       = 'h150;
localparam int REG_INIT_RESET     = 'h180;
localparam int REG_INIT_CKE       = 'h184;
localparam int REG_MRT_VALUE      = 'h1C0;
localparam int REG_MRT_WAIT       = 'h1C4;
localparam int REG_MRT_STRIDE     = 8;
localparam int REG_REGION_DEFAULT = 'h240;
localparam int REG_REGION_CFG     = 'h280;
localparam int REG_REGION_LIMIT   = 'h284;
localparam int REG_REGION_STRIDE  = 8;
localparam int REG_SCRUB_INTERVAL = 'h300;
localparam int REG_SCRUB_POS      = 'h304;
localparam int REG_SCRUB_PASSES   = 'h308;
localparam int REG_PROF_CTRL      = 'h340;
localparam int REG_PROF_ROW_START = 'h344;
localparam int REG_PROF_ROW_END   = 'h348;
localparam int REG_PROF_SEED      = 'h34C;
localparam int REG_PROF_HOLD      = 'h350;
localparam int REG_PROF_STATUS    = 'h354;
localparam int REG_ERR_LOG        = 'h400;
localparam int REG_ERR_ADDR       = 'h404;
localparam int REG_ERR_SYND       = 'h408;
localparam int REG_CNT_CLEAR      = 'h40C;
localparam int REG_ERR_CNT        = 'h440;
localparam int REG_FLIPS_1TO0     = 'h500;
localparam int REG_FLIPS_0TO1     = 'h504;
localparam int REG_FLIPS_STRIDE   = 8;

// STATUS bits
localparam int STATUS_INIT_BUSY   = 0;
localparam int STATUS_INIT_DONE   = 1;
localparam int STATUS_INIT_ERROR  = 2;
localparam int STATUS_MR_BUSY     = 3;
localparam int STATUS_PHYMSTR     = 4;
localparam int STATUS_DBI_BUSY    = 5;
localparam int STATUS_RANK_SREF   = 8;
localparam int STATUS_RANK_PDOWN  = 10;
localparam int STATUS_PROF_BUSY   = 12;
localparam int STATUS_PROF_DONE   = 13;

// PROF_STATUS fields
localparam int PROF_STATUS_BUSY    = 0;
localparam int PROF_STATUS_DONE    = 1;
localparam int PROF_STATUS_INVALID = 2;
localparam int PROF_STATUS_PHASE   = 4;
localparam int PROF_PHASE_HOLD     = 3;
localparam int PROF_PHASE_COMPARE  = 4;
localparam int PROF_PHASE_DONE     = 5;

// INT_STATUS bits
localparam int INT_CORR           = 0;
localparam int INT_UNCORR         = 1;
localparam int INT_CONTRA         = 2;
localparam int INT_PROF_DONE      = 3;
localparam int INT_INIT_DONE      = 4;
localparam int INT_SCRUB          = 5;
localparam int INT_PHYMSTR        = 6;
localparam int INT_PROF_INVALID   = 7;

// Identifier
localparam bit [31:0] ID_VALUE    = 32'h5444_4D43;
