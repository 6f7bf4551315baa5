// ============================================================================
// tdmc_cov.sv : test plan cover points of the controller
// ============================================================================
module tdmc_cov
  import tdmc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pclk,
    input logic presetn,

    // AXI handshakes
    input logic [NUM_PORTS-1:0]               s_axi_awvalid,
    input logic [NUM_PORTS-1:0]               s_axi_awready,
    input logic [NUM_PORTS-1:0]               s_axi_awlock,
    input logic [NUM_PORTS-1:0][AXI_ID_W-1:0] s_axi_awid,
    input logic [NUM_PORTS-1:0]               s_axi_bvalid,
    input logic [NUM_PORTS-1:0]               s_axi_bready,
    input logic [NUM_PORTS-1:0][         1:0] s_axi_bresp,
    input logic [NUM_PORTS-1:0][AXI_ID_W-1:0] s_axi_bid,
    input logic [NUM_PORTS-1:0]               s_axi_arvalid,
    input logic [NUM_PORTS-1:0]               s_axi_arready,
    input logic [NUM_PORTS-1:0]               s_axi_rvalid,
    input logic [NUM_PORTS-1:0]               s_axi_rready,
    input logic [NUM_PORTS-1:0][         1:0] s_axi_rresp,
    input logic [NUM_PORTS-1:0]               s_axi_rlast,

    // APB
    input logic psel,
    input logic penable,
    input logic pready,

    // DFI
    input logic [DFI_PHASES*DFI_ADDR_W-1:0] dfi_address,
    input logic [           DFI_PHASES-1:0] dfi_act_n,
    input logic [ DFI_PHASES*MAX_RANKS-1:0] dfi_cs_n,
    input logic [ DFI_PHASES*MAX_RANKS-1:0] dfi_cke,
    input logic                             dfi_init_start,
    input logic                             dfi_phymstr_req,
    input logic                             dfi_phyupd_req,
    input logic                             dfi_ctrlupd_req,

    // Internal signals
    input cas_cmd_t                    cas,
    input logic                        wr_dbi_active,
    input logic                        rd_dbi_active,
    input logic                        insert_valid,
    input logic      [    ENTRY_W-1:0] insert_idx,
    input entry_t                      insert_entry,
    input logic      [            1:0] retire_valid,
    input logic                        drop_valid,
    input axi_resp_e                   drop_code,
    input logic                        drop_write,
    input logic                        rd_result_valid,
    input rd_info_t                    rd_result_info,
    input logic                        batch_end_valid,
    input batch_end_e                  batch_end_cause
);

  // ==========================================================================
  // Port traffic in flight
  // ==========================================================================
  localparam int unsigned COUNT_W = 16;

  logic [COUNT_W-1:0] axi_outstanding;
  logic [COUNT_W-1:0] queue_used;
  logic               pending;
  logic               apb_busy;

  always @(posedge clk) begin
    logic [COUNT_W-1:0] count;
    if (!rst_n) begin
      axi_outstanding <= '0;
      queue_used      <= '0;
    end else begin
      count = axi_outstanding;
      for (int p = 0; p < NUM_PORTS; p++) begin
        count = count + COUNT_W'(s_axi_awvalid[p] && s_axi_awready[p]);
        count = count + COUNT_W'(s_axi_arvalid[p] && s_axi_arready[p]);
        count = count - COUNT_W'(s_axi_bvalid[p] && s_axi_bready[p]);
        count = count - COUNT_W'(s_axi_rvalid[p] && s_axi_rready[p] && s_axi_rlast[p]);
      end
      axi_outstanding <= count;
      queue_used <= queue_used + COUNT_W'(insert_valid) - COUNT_W'(retire_valid[0])
          - COUNT_W'(retire_valid[1]);
    end
  end

  assign pending  = (axi_outstanding != '0) || (queue_used != '0);
  assign apb_busy = psel;

  // ==========================================================================
  // Coding mode, polarity and DBI at every CAS
  // ==========================================================================
  code_mode_e cas_mode;
  cell_pol_e  cas_pol;
  logic       cas_rd_dbi;
  logic       cas_wr_dbi;

  covergroup coding_cg;
    cp_mode: coverpoint cas_mode {
      bins secded = {CODE_SECDED};
      bins byteinv = {CODE_BYTEINV};
      bins wordinv = {CODE_WORDINV};
      bins raw = {CODE_RAW};
    }
    cp_pol: coverpoint cas_pol {bins true_cell = {POL_TRUE}; bins anti_cell = {POL_ANTI};}
    cp_rd_dbi: coverpoint cas_rd_dbi {bins off = {1'b0}; bins on = {1'b1};}
    cp_wr_dbi: coverpoint cas_wr_dbi {bins off = {1'b0}; bins on = {1'b1};}
    x_coding: cross cp_mode, cp_pol, cp_rd_dbi, cp_wr_dbi;
  endgroup

  coding_cg coding = new;

  always @(posedge clk) begin
    if (rst_n && cas.valid) begin
      cas_mode   = cas.tag.attr.mode;
      cas_pol    = cas.tag.attr.pol;
      cas_rd_dbi = rd_dbi_active;
      cas_wr_dbi = wr_dbi_active;
      coding.sample();
    end
  end

  // ==========================================================================
  // DRAM commands per rank, decoded at the DFI
  // ==========================================================================
  typedef enum int {
    CMD_ACT,
    CMD_PRE,
    CMD_PREA,
    CMD_RD,
    CMD_RDA,
    CMD_WR,
    CMD_WRA,
    CMD_REF,
    CMD_MRS,
    CMD_ZQCS,
    CMD_ZQCL,
    CMD_SRE,
    CMD_SRX,
    CMD_PDE,
    CMD_PDX,
    CMD_OTHER
  } dram_cmd_e;

  localparam int unsigned CKE_PHASE = DFI_PHASES - 1;

  dram_cmd_e              cmd_kind;
  int                     cmd_rank;
  logic   [MAX_RANKS-1:0] cke_last;
  logic   [MAX_RANKS-1:0] in_sref;
  logic   [MAX_RANKS-1:0] in_pdown;

  covergroup command_cg;
    cp_kind: coverpoint cmd_kind {
      bins act = {CMD_ACT};
      bins pre = {CMD_PRE};
      bins prea = {CMD_PREA};
      bins rd = {CMD_RD};
      bins rda = {CMD_RDA};
      bins wr = {CMD_WR};
      bins wra = {CMD_WRA};
      bins ref_all = {CMD_REF};
      bins mrs = {CMD_MRS};
      bins zqcs = {CMD_ZQCS};
      bins zqcl = {CMD_ZQCL};
      bins sre = {CMD_SRE};
      bins srx = {CMD_SRX};
      bins pde = {CMD_PDE};
      bins pdx = {CMD_PDX};
    }
    cp_rank: coverpoint cmd_rank {bins rank0 = {0}; bins rank1 = {1};}
    x_command: cross cp_kind, cp_rank;
  endgroup

  command_cg command = new;

  function automatic dram_cmd_e decode(logic act_n, logic [DFI_ADDR_W-1:0] address);
    if (!act_n) return CMD_ACT;
    case (address[16:14])
      3'b000:  return CMD_MRS;
      3'b001:  return CMD_REF;
      3'b010:  return address[10] ? CMD_PREA : CMD_PRE;
      3'b100:  return address[10] ? CMD_WRA : CMD_WR;
      3'b101:  return address[10] ? CMD_RDA : CMD_RD;
      3'b110:  return address[10] ? CMD_ZQCL : CMD_ZQCS;
      default: return CMD_OTHER;
    endcase
  endfunction

  // A CKE fall with REF is SRE and without a command PDE. A rise is the exit
  // of the state entered, and the rise after power-up or reset is neither.
  always @(posedge clk) begin
    if (!rst_n) begin
      cke_last   <= '0;
      in_sref    = '0;
      in_pdown   = '0;
    end else begin
      for (int p = 0; p < DFI_PHASES; p++) begin
        for (int r = 0; r < MAX_RANKS; r++) begin
          logic      cke_now;
          logic      cke_before;
          logic      selected;
          dram_cmd_e kind;
          cke_now    = dfi_cke[p*MAX_RANKS+r];
          cke_before = (p == 0) ? cke_last[r] : dfi_cke[(p-1)*MAX_RANKS+r];
          selected   = !dfi_cs_n[p*MAX_RANKS+r];
          kind       = decode(dfi_act_n[p], dfi_address[p*DFI_ADDR_W+:DFI_ADDR_W]);
          cmd_rank   = r;
          if (cke_before && !cke_now) begin
            cmd_kind    = (selected && kind == CMD_REF) ? CMD_SRE : CMD_PDE;
            in_sref[r]  = (cmd_kind == CMD_SRE);
            in_pdown[r] = (cmd_kind == CMD_PDE);
            command.sample();
          end else if (!cke_before && cke_now) begin
            if (in_sref[r] || in_pdown[r]) begin
              cmd_kind = in_sref[r] ? CMD_SRX : CMD_PDX;
              command.sample();
            end
            in_sref[r]  = 1'b0;
            in_pdown[r] = 1'b0;
          end else if (selected) begin
            cmd_kind = kind;
            command.sample();
          end
        end
      end
      cke_last <= dfi_cke[CKE_PHASE*MAX_RANKS+:MAX_RANKS];
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================
  typedef enum int {
    RESP_KIND_OKAY,
    RESP_KIND_EXOKAY,
    RESP_KIND_EXCL_FAIL,
    RESP_KIND_SLVERR,
    RESP_KIND_DECERR,
    RESP_KIND_SLVERR_POISONED,
    RESP_KIND_SLVERR_OFFLINE
  } resp_kind_e;

  resp_kind_e resp_kind;
  logic       resp_write;

  covergroup response_cg;
    cp_kind: coverpoint resp_kind {
      bins okay = {RESP_KIND_OKAY};
      bins exokay = {RESP_KIND_EXOKAY};
      bins excl_fail = {RESP_KIND_EXCL_FAIL};
      bins slverr = {RESP_KIND_SLVERR};
      bins decerr = {RESP_KIND_DECERR};
    }
    cp_write: coverpoint resp_write {bins read = {1'b0}; bins write = {1'b1};}
    x_response: cross cp_kind, cp_write;
  endgroup

  // SLVERR causes are told apart inside: a poisoned line at the read path, an
  // offline rank at the address map
  covergroup slverr_cg;
    cp_cause: coverpoint resp_kind {
      bins poisoned = {RESP_KIND_SLVERR_POISONED};
      bins offline = {RESP_KIND_SLVERR_OFFLINE};
    }
    cp_write: coverpoint resp_write {bins read = {1'b0}; bins write = {1'b1};}
    x_slverr: cross cp_cause, cp_write;
  endgroup

  response_cg response = new;
  slverr_cg   slverr = new;

  // Exclusive writes in flight per port and ID, in AW order
  bit excl_writes[NUM_PORTS][2**AXI_ID_W][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int i = 0; i < 2 ** AXI_ID_W; i++) excl_writes[p][i].delete();
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (s_axi_awvalid[p] && s_axi_awready[p]) excl_writes[p][s_axi_awid[p]].push_back(s_axi_awlock[p]);
        if (s_axi_bvalid[p] && s_axi_bready[p]) begin
          bit locked;
          locked = (excl_writes[p][s_axi_bid[p]].size() != 0) ? excl_writes[p][s_axi_bid[p]].pop_front() : 1'b0;
          resp_write = 1'b1;
          case (axi_resp_e'(s_axi_bresp[p]))
            RESP_OKAY:   resp_kind = locked ? RESP_KIND_EXCL_FAIL : RESP_KIND_OKAY;
            RESP_EXOKAY: resp_kind = RESP_KIND_EXOKAY;
            RESP_SLVERR: resp_kind = RESP_KIND_SLVERR;
            default:     resp_kind = RESP_KIND_DECERR;
          endcase
          response.sample();
        end
        if (s_axi_rvalid[p] && s_axi_rready[p]) begin
          resp_write = 1'b0;
          case (axi_resp_e'(s_axi_rresp[p]))
            RESP_OKAY:   resp_kind = RESP_KIND_OKAY;
            RESP_EXOKAY: resp_kind = RESP_KIND_EXOKAY;
            RESP_SLVERR: resp_kind = RESP_KIND_SLVERR;
            default:     resp_kind = RESP_KIND_DECERR;
          endcase
          response.sample();
        end
      end
      if (rd_result_valid && rd_result_info.tag.src < SRC_W'(NUM_PORTS) &&
          (rd_result_info.status == RD_UNCORR || rd_result_info.status == RD_CONTRA) &&
          (rd_result_info.tag.op == OP_READ || rd_result_info.tag.op == OP_PWRITE)) begin
        resp_kind  = RESP_KIND_SLVERR_POISONED;
        resp_write = (rd_result_info.tag.op == OP_PWRITE);
        slverr.sample();
      end
      if (drop_valid && drop_code == RESP_SLVERR) begin
        resp_kind  = RESP_KIND_SLVERR_OFFLINE;
        resp_write = drop_write;
        slverr.sample();
      end
    end
  end

  // ==========================================================================
  // Scheduler batch end and mode switch
  // ==========================================================================
  batch_end_e end_cause;

  covergroup batch_end_cg;
    cp_cause: coverpoint end_cause {
      bins wm_high = {BATCH_END_WM_HIGH};
      bins no_read = {BATCH_END_NO_READ};
      bins wr_urgent = {BATCH_END_WR_URGENT};
      bins wr_blocking = {BATCH_END_WR_BLOCKING};
      bins wm_low = {BATCH_END_WM_LOW};
      bins wr_idle = {BATCH_END_WR_IDLE};
      bins pressing = {BATCH_END_PRESSING};
      bins length = {BATCH_END_LENGTH};
      bins idle = {BATCH_END_IDLE};
      bins guar = {BATCH_END_GUAR};
      bins empty = {BATCH_END_EMPTY};
      bins phase = {BATCH_END_PHASE};
    }
  endgroup

  batch_end_cg batch_end = new;

  always @(posedge clk) begin
    if (rst_n && batch_end_valid) begin
      end_cause = batch_end_cause;
      batch_end.sample();
    end
  end

  // ==========================================================================
  // Same-line chains at queue insert
  // ==========================================================================
  typedef enum int {
    CHAIN_RD_AFTER_WR_OTHER_PORT,
    CHAIN_WR_AFTER_RD_OTHER_PORT,
    CHAIN_RD_AFTER_WR_SAME_PORT,
    CHAIN_WR_AFTER_RD_SAME_PORT,
    CHAIN_WR_AFTER_WR,
    CHAIN_RD_AFTER_PWR,
    CHAIN_PWR_AFTER_RD,
    CHAIN_PWR_AFTER_PWR,
    CHAIN_PWR_AFTER_WR,
    CHAIN_WR_AFTER_PWR,
    CHAIN_WR_AFTER_SCRUB,
    CHAIN_SCRUB_AFTER_WR,
    CHAIN_OTHER
  } chain_case_e;

  req_op_e           entry_op [1<<ENTRY_W];
  logic [SRC_W-1:0]  entry_src[1<<ENTRY_W];
  chain_case_e       chain_case;

  covergroup chain_cg;
    cp_case: coverpoint chain_case {
      bins rd_after_wr_other_port = {CHAIN_RD_AFTER_WR_OTHER_PORT};
      bins wr_after_rd_other_port = {CHAIN_WR_AFTER_RD_OTHER_PORT};
      bins rd_after_wr_same_port = {CHAIN_RD_AFTER_WR_SAME_PORT};
      bins wr_after_rd_same_port = {CHAIN_WR_AFTER_RD_SAME_PORT};
      bins wr_after_wr = {CHAIN_WR_AFTER_WR};
      bins rd_after_pwr = {CHAIN_RD_AFTER_PWR};
      bins pwr_after_rd = {CHAIN_PWR_AFTER_RD};
      bins pwr_after_pwr = {CHAIN_PWR_AFTER_PWR};
      bins pwr_after_wr = {CHAIN_PWR_AFTER_WR};
      bins wr_after_pwr = {CHAIN_WR_AFTER_PWR};
      bins wr_after_scrub = {CHAIN_WR_AFTER_SCRUB};
      bins scrub_after_wr = {CHAIN_SCRUB_AFTER_WR};
    }
  endgroup

  chain_cg chain = new;

  function automatic chain_case_e classify(req_op_e first, logic [SRC_W-1:0] first_src,
                                           req_op_e second, logic [SRC_W-1:0] second_src);
    logic same;
    logic first_port;
    logic second_port;
    same         = (first_src == second_src);
    first_port   = (first_src < SRC_W'(NUM_PORTS));
    second_port  = (second_src < SRC_W'(NUM_PORTS));
    if (first == OP_SCRUB && second_port && second inside {OP_WRITE, OP_PWRITE})
      return CHAIN_WR_AFTER_SCRUB;
    if (second == OP_SCRUB && first_port && first inside {OP_WRITE, OP_PWRITE})
      return CHAIN_SCRUB_AFTER_WR;
    if (!first_port || !second_port) return CHAIN_OTHER;
    case ({first, second})
      {OP_WRITE, OP_READ}:    return same ? CHAIN_RD_AFTER_WR_SAME_PORT : CHAIN_RD_AFTER_WR_OTHER_PORT;
      {OP_READ, OP_WRITE}:    return same ? CHAIN_WR_AFTER_RD_SAME_PORT : CHAIN_WR_AFTER_RD_OTHER_PORT;
      {OP_WRITE, OP_WRITE}:   return CHAIN_WR_AFTER_WR;
      {OP_PWRITE, OP_READ}:   return CHAIN_RD_AFTER_PWR;
      {OP_READ, OP_PWRITE}:   return CHAIN_PWR_AFTER_RD;
      {OP_PWRITE, OP_PWRITE}: return CHAIN_PWR_AFTER_PWR;
      {OP_WRITE, OP_PWRITE}:  return CHAIN_PWR_AFTER_WR;
      {OP_PWRITE, OP_WRITE}:  return CHAIN_WR_AFTER_PWR;
      default:                return CHAIN_OTHER;
    endcase
  endfunction

  always @(posedge clk) begin
    if (rst_n && insert_valid) begin
      if (insert_entry.pred_valid) begin
        chain_case = classify(entry_op[insert_entry.pred], entry_src[insert_entry.pred],
                              insert_entry.op, insert_entry.src);
        chain.sample();
      end
      entry_op[insert_idx]  <= insert_entry.op;
      entry_src[insert_idx] <= insert_entry.src;
    end
  end

  // ==========================================================================
  // Resets in mid-traffic
  // ==========================================================================
  typedef enum int {
    RESET_CORE_AXI,
    RESET_CORE_APB,
    RESET_APB_AXI,
    RESET_APB_APB
  } reset_case_e;

  reset_case_e reset_case;
  logic        rst_n_last;
  logic        presetn_last;

  covergroup reset_cg;
    cp_case: coverpoint reset_case {
      bins core_with_axi = {RESET_CORE_AXI};
      bins core_with_apb = {RESET_CORE_APB};
      bins apb_with_axi = {RESET_APB_AXI};
      bins apb_with_apb = {RESET_APB_APB};
    }
  endgroup

  reset_cg resets = new;

  // The AXI count of the core domain is read before the core reset clears it
  always @(posedge clk) begin
    rst_n_last <= rst_n;
    if (rst_n_last && !rst_n) begin
      if (axi_outstanding != '0) begin
        reset_case = RESET_CORE_AXI;
        resets.sample();
      end
      if (apb_busy) begin
        reset_case = RESET_CORE_APB;
        resets.sample();
      end
    end
  end

  always @(posedge pclk) begin
    presetn_last <= presetn;
    if (presetn_last && !presetn) begin
      if (axi_outstanding != '0) begin
        reset_case = RESET_APB_AXI;
        resets.sample();
      end
      if (apb_busy && !(penable && pready)) begin
        reset_case = RESET_APB_APB;
        resets.sample();
      end
    end
  end

  // ==========================================================================
  // DFI handshakes started with a command pending
  // ==========================================================================
  typedef enum int {
    HS_PHYUPD,
    HS_PHYMSTR,
    HS_CTRLUPD,
    HS_INIT
  } handshake_e;

  handshake_e handshake;
  logic       phyupd_last;
  logic       phymstr_last;
  logic       ctrlupd_last;
  logic       init_last;

  covergroup handshake_cg;
    cp_handshake: coverpoint handshake {
      bins phyupd = {HS_PHYUPD};
      bins phymstr = {HS_PHYMSTR};
      bins ctrlupd = {HS_CTRLUPD};
      bins init = {HS_INIT};
    }
  endgroup

  handshake_cg handshakes = new;

  always @(posedge clk) begin
    if (!rst_n) begin
      phyupd_last  <= 1'b0;
      phymstr_last <= 1'b0;
      ctrlupd_last <= 1'b0;
      init_last    <= 1'b0;
    end else begin
      phyupd_last  <= dfi_phyupd_req;
      phymstr_last <= dfi_phymstr_req;
      ctrlupd_last <= dfi_ctrlupd_req;
      init_last    <= dfi_init_start;
      if (pending) begin
        if (dfi_phyupd_req && !phyupd_last) begin
          handshake = HS_PHYUPD;
          handshakes.sample();
        end
        if (dfi_phymstr_req && !phymstr_last) begin
          handshake = HS_PHYMSTR;
          handshakes.sample();
        end
        if (dfi_ctrlupd_req && !ctrlupd_last) begin
          handshake = HS_CTRLUPD;
          handshakes.sample();
        end
        if (dfi_init_start && !init_last) begin
          handshake = HS_INIT;
          handshakes.sample();
        end
      end
    end
  end
endmodule
