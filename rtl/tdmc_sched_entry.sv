// ============================================================================
// tdmc_sched_entry.sv : scheduler queue entry state
// ============================================================================
module tdmc_sched_entry
  import tdmc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Insert and final events
    input logic                      insert_en,
    input entry_t                    insert_entry,
    input logic                      insert_pred_valid,
    input logic   [1:0]              retire_valid,
    input logic   [1:0][ENTRY_W-1:0] retire_idx,

    // Issue and read result
    input logic       cas_picked,
    input logic       result_en,
    input rd_status_e result_status,

    // Escalation
    input logic [11:0] age_thresh,
    input logic [11:0] escal_time,
    input logic        rank_blocked,

    // Priority inherited from entries chained behind this one
    input logic               inherit_urgent,
    input logic [CLASS_W-1:0] inherit_cls,
    input logic               inherit_read,

    // Open rows
    input logic [NUM_BANKS-1:0]            bank_open,
    input logic [NUM_BANKS-1:0][ROW_W-1:0] bank_row,

    output logic                     valid,
    output entry_t                   entry,
    output logic                     ready,
    output logic                     pred_wait,
    output logic                     waiting,
    output logic                     want_read,
    output logic                     want_write,
    output logic                     rmw_read,
    output logic                     urgent,
    output logic   [    CLASS_W-1:0] cls,
    output logic                     blocks_read,
    output logic   [FLAT_BANK_W-1:0] bank,
    output logic                     row_open,
    output logic                     row_hit,
    output logic                     final_cas,
    output logic                     cancel
);

  typedef enum logic [1:0] {
    PH_READ  = 2'd0,
    PH_WAIT  = 2'd1,
    PH_WRITE = 2'd2
  } phase_e;

  localparam int unsigned AGE_W = 13;

  phase_e               phase;
  logic                 pred_valid;
  logic   [  AGE_W-1:0] age;
  logic   [       11:0] escal_count;
  logic   [CLASS_W-1:0] own_cls;
  logic                 own_urgent;
  logic                 inh_urgent;
  logic   [CLASS_W-1:0] inh_cls;
  logic                 inh_read;
  logic                 two_phase;

  // ==========================================================================
  // Decoded state
  // ==========================================================================
  assign two_phase   = (entry.op == OP_PWRITE) || (entry.op == OP_SCRUB);
  assign bank        = flat_bank(entry.addr.rank, entry.addr.bg, entry.addr.ba);
  assign row_open    = bank_open[bank];
  assign row_hit     = valid && row_open && (bank_row[bank] == entry.addr.row);

  assign ready       = valid && !pred_valid && (phase != PH_WAIT);
  assign pred_wait   = valid && pred_valid;
  assign waiting     = valid && (phase == PH_WAIT);
  assign want_read   = valid && (phase == PH_READ);
  assign want_write  = valid && (phase == PH_WRITE);
  assign rmw_read    = two_phase && (phase == PH_READ);
  assign final_cas   = !rmw_read;

  assign urgent      = own_urgent || inh_urgent;
  assign cls         = (inh_cls > own_cls) ? inh_cls : own_cls;
  assign blocks_read = inh_read;

  // A cancelled RMW or a scrub whose line needs no write-back ends here
  always_comb begin
    cancel = 1'b0;
    if (result_en && (phase == PH_WAIT)) begin
      if (entry.op == OP_SCRUB) begin
        cancel = (result_status != RD_CORRECTED);
      end else begin
        cancel = (result_status == RD_UNCORR) || (result_status == RD_CONTRA);
      end
    end
  end

  // ==========================================================================
  // Lifecycle
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid      <= 1'b0;
      phase      <= PH_READ;
      pred_valid <= 1'b0;
    end else if (insert_en) begin
      valid      <= 1'b1;
      pred_valid <= insert_pred_valid;
      if ((insert_entry.op == OP_WRITE) || (insert_entry.op == OP_FILL)) begin
        phase <= PH_WRITE;
      end else begin
        phase <= PH_READ;
      end
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (retire_valid[k] && (retire_idx[k] == entry.pred)) begin
          pred_valid <= 1'b0;
        end
      end

      if (cas_picked) begin
        if (final_cas) begin
          valid <= 1'b0;
        end else begin
          phase <= PH_WAIT;
        end
      end

      if (cancel) begin
        valid <= 1'b0;
      end else if (result_en && (phase == PH_WAIT)) begin
        phase <= PH_WRITE;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (insert_en) begin
      entry <= insert_entry;
    end
  end

  // ==========================================================================
  // Age, escalation and inheritance
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age         <= '0;
      escal_count <= '0;
      own_cls     <= '0;
      own_urgent  <= 1'b0;
      inh_urgent  <= 1'b0;
      inh_cls     <= '0;
      inh_read    <= 1'b0;
    end else if (insert_en) begin
      age         <= '0;
      escal_count <= '0;
      own_cls     <= insert_entry.cls;
      own_urgent  <= 1'b0;
      inh_urgent  <= 1'b0;
      inh_cls     <= '0;
      inh_read    <= 1'b0;
    end else if (valid) begin
      // Age and class stand still while the rank is blocked for
      // maintenance, so that entries waiting through a refresh do not turn
      // urgent or top-class ahead of the rank's own top-class requests
      if (!rank_blocked) begin
        if (age != '1) begin
          age <= age + AGE_W'(1);
        end
        own_urgent <= (age >= AGE_W'(age_thresh));

        if ((escal_time != '0) && (escal_count >= escal_time - 12'd1)) begin
          escal_count <= '0;
          if (own_cls != CLASS_W'(CLASS_TOP)) begin
            own_cls <= own_cls + CLASS_W'(1);
          end
        end else begin
          escal_count <= escal_count + 12'd1;
        end
      end

      inh_urgent <= inherit_urgent;
      inh_cls    <= inherit_cls;
      inh_read   <= inherit_read;
    end
  end

endmodule
