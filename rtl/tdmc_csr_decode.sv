// ============================================================================
// tdmc_csr_decode.sv : register address decode
// ============================================================================
module tdmc_csr_decode
  import tdmc_pkg::*;
  import tdmc_csr_pkg::*;
(
    input  logic [APB_ADDR_W-1:0] addr,
    output reg_e                  sel,
    output logic [   INDEX_W-1:0] idx,
    output logic                  sel_rwt
);

  // ==========================================================================
  // Decode
  // ==========================================================================
  logic [APB_ADDR_W-1:0] word_addr;

  // Byte lanes of the address are ignored
  assign word_addr = {addr[APB_ADDR_W-1:2], 2'b00};

  logic unused_byte_lanes;
  assign unused_byte_lanes = ^addr[1:0];

  always_comb begin
    sel = R_NONE;
    idx = '0;
    unique case (word_addr)
      A_ID:             sel = R_ID;
      A_CTRL:           sel = R_CTRL;
      A_STATUS:         sel = R_STATUS;
      A_INIT_CMD:       sel = R_INIT_CMD;
      A_MR_CMD:         sel = R_MR_CMD;
      A_RANK_OFFLINE:   sel = R_RANK_OFFLINE;
      A_INT_STATUS:     sel = R_INT_STATUS;
      A_INT_ENABLE:     sel = R_INT_ENABLE;
      A_TIM_LAT:        sel = R_TIM_LAT;
      A_TIM_ACT:        sel = R_TIM_ACT;
      A_TIM_CAS:        sel = R_TIM_CAS;
      A_TIM_RRD:        sel = R_TIM_RRD;
      A_TIM_TURN:       sel = R_TIM_TURN;
      A_TIM_PWR:        sel = R_TIM_PWR;
      A_TIM_RFC:        sel = R_TIM_RFC;
      A_TIM_XS:         sel = R_TIM_XS;
      A_TIM_ZQ:         sel = R_TIM_ZQ;
      A_TIM_ZQINIT:     sel = R_TIM_ZQINIT;
      A_TIM_REFI:       sel = R_TIM_REFI;
      A_TIM_CKSR:       sel = R_TIM_CKSR;
      A_GEOM:           sel = R_GEOM;
      A_MAP_RANK_BG:    sel = R_MAP_RANK_BG;
      A_MAP_BA:         sel = R_MAP_BA;
      A_DFI_LAT:        sel = R_DFI_LAT;
      A_DFI_ODT:        sel = R_DFI_ODT;
      A_DFI_UPD:        sel = R_DFI_UPD;
      A_DFI_CTRLUPD:    sel = R_DFI_CTRLUPD;
      A_PHYMSTR_MAX:    sel = R_PHYMSTR_MAX;
      A_PHYMSTR_RESP:   sel = R_PHYMSTR_RESP;
      A_SCHED_ROW:      sel = R_SCHED_ROW;
      A_SCHED_WM:       sel = R_SCHED_WM;
      A_SCHED_AGE:      sel = R_SCHED_AGE;
      A_QOS_MAP:        sel = R_QOS_MAP;
      A_SCHED_BATCH:    sel = R_SCHED_BATCH;
      A_REF_CTRL:       sel = R_REF_CTRL;
      A_ZQ_INTERVAL:    sel = R_ZQ_INTERVAL;
      A_PD_IDLE:        sel = R_PD_IDLE;
      A_SR_IDLE:        sel = R_SR_IDLE;
      A_ZQ_LIMIT:       sel = R_ZQ_LIMIT;
      A_INIT_RESET:     sel = R_INIT_RESET;
      A_INIT_CKE:       sel = R_INIT_CKE;
      A_REGION_DEFAULT: sel = R_REGION_DEFAULT;
      A_SCRUB_INTERVAL: sel = R_SCRUB_INTERVAL;
      A_SCRUB_POS:      sel = R_SCRUB_POS;
      A_SCRUB_PASSES:   sel = R_SCRUB_PASSES;
      A_PROF_CTRL:      sel = R_PROF_CTRL;
      A_PROF_ROW_START: sel = R_PROF_ROW_START;
      A_PROF_ROW_END:   sel = R_PROF_ROW_END;
      A_PROF_SEED:      sel = R_PROF_SEED;
      A_PROF_HOLD:      sel = R_PROF_HOLD;
      A_PROF_STATUS:    sel = R_PROF_STATUS;
      A_ERR_LOG:        sel = R_ERR_LOG;
      A_ERR_ADDR:       sel = R_ERR_ADDR;
      A_ERR_SYND:       sel = R_ERR_SYND;
      A_CNT_CLEAR:      sel = R_CNT_CLEAR;
      default: begin
        for (int n = 0; n < MAP_ROW_REGS; n++) begin
          if (word_addr == A_MAP_ROW + APB_ADDR_W'(4 * n)) begin
            sel = R_MAP_ROW;
            idx = INDEX_W'(n);
          end
        end
        for (int n = 0; n < MAP_COL_REGS; n++) begin
          if (word_addr == A_MAP_COL + APB_ADDR_W'(4 * n)) begin
            sel = R_MAP_COL;
            idx = INDEX_W'(n);
          end
        end
        for (int n = 0; n < NUM_PORTS; n++) begin
          if (word_addr == A_PORT_RATE + APB_ADDR_W'(8 * n)) begin
            sel = R_PORT_RATE;
            idx = INDEX_W'(n);
          end
          if (word_addr == A_PORT_QUOTA + APB_ADDR_W'(8 * n)) begin
            sel = R_PORT_QUOTA;
            idx = INDEX_W'(n);
          end
          if (word_addr == A_PORT_WQUOTA + APB_ADDR_W'(4 * n)) begin
            sel = R_PORT_WQUOTA;
            idx = INDEX_W'(n);
          end
        end
        for (int n = 0; n < MR_TABLE_DEPTH; n++) begin
          if (word_addr == A_MRT_VALUE + APB_ADDR_W'(8 * n)) begin
            sel = R_MRT_VALUE;
            idx = INDEX_W'(n);
          end
          if (word_addr == A_MRT_WAIT + APB_ADDR_W'(8 * n)) begin
            sel = R_MRT_WAIT;
            idx = INDEX_W'(n);
          end
        end
        for (int n = 0; n < NUM_REGIONS; n++) begin
          if (word_addr == A_REGION_CFG + APB_ADDR_W'(8 * n)) begin
            sel = R_REGION_CFG;
            idx = INDEX_W'(n);
          end
          if (word_addr == A_REGION_LIMIT + APB_ADDR_W'(8 * n)) begin
            sel = R_REGION_LIMIT;
            idx = INDEX_W'(n);
          end
        end
        for (int n = 0; n < NUM_REGION_CNT; n++) begin
          if (word_addr == A_ERR_CNT + APB_ADDR_W'(4 * n)) begin
            sel = R_ERR_CNT;
            idx = INDEX_W'(n);
          end
          if (word_addr == A_FLIPS_1TO0 + APB_ADDR_W'(8 * n)) begin
            sel = R_FLIPS_1TO0;
            idx = INDEX_W'(n);
          end
          if (word_addr == A_FLIPS_0TO1 + APB_ADDR_W'(8 * n)) begin
            sel = R_FLIPS_0TO1;
            idx = INDEX_W'(n);
          end
        end
      end
    endcase
  end

  always_comb begin
    unique case (sel)
      R_TIM_LAT, R_TIM_ACT, R_TIM_CAS, R_TIM_RRD, R_TIM_TURN, R_TIM_PWR, R_TIM_RFC, R_TIM_XS,
          R_TIM_ZQ, R_TIM_ZQINIT, R_TIM_REFI, R_TIM_CKSR, R_GEOM, R_MAP_RANK_BG, R_MAP_BA, R_MAP_ROW,
          R_MAP_COL, R_DFI_LAT, R_DFI_ODT:
      sel_rwt = 1'b1;
      default: sel_rwt = 1'b0;
    endcase
  end

endmodule
