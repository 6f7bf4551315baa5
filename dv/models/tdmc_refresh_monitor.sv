// ============================================================================
// tdmc_refresh_monitor.sv : refresh credit of each rank from the pins
// ============================================================================

// Counts the controller's refresh ticks against the REFs seen at the pins.
// Ticks start T_REFI/4 - 1 cycles after the counting origin and follow every
// T_REFI/4 cycles. The origin is the end of initialization and is moved to
// every SRX, which also clears the credit. Owed is ticks less REFs, so a
// negative value is a pulled-in credit.
class tdmc_refresh_monitor extends tdmc_dram_observer;

  localparam int RANKS = tdmc_pkg::MAX_RANKS;

  // Cycles a tick may sit ahead of an SRE without being owed, covering the
  // few cycles between the DFI init handshake and STATUS.INIT_DONE
  longint slack         = 8;
  longint period;
  bit     enabled       [RANKS];
  longint origin        [RANKS];
  int     refs          [RANKS];
  longint early_refs    [RANKS][$];
  int     most_owed     [RANKS];
  int     sre_count     [RANKS];
  int     owed_at_sre   [RANKS];
  string  errors        [$];

  function new(tdmc_ddr4_rank_model dram);
    super.new();
    dram.observers.push_back(this);
    for (int r = 0; r < RANKS; r++) begin
      enabled[r]     = 1'b0;
      most_owed[r]   = 0;
      sre_count[r]   = 0;
      owed_at_sre[r] = 0;
    end
  endfunction

  function void start(longint cycle, int t_refi);
    period = longint'(t_refi) / 4;
    for (int r = 0; r < RANKS; r++) begin
      enabled[r] = 1'b1;
      origin[r]  = cycle;
      refs[r]    = 0;
      foreach (early_refs[r][i]) if (early_refs[r][i] >= cycle) refs[r]++;
    end
  endfunction

  function int ticks(int rank, longint cycle);
    longint first = origin[rank] + period - 1;
    if (cycle < first) return 0;
    return int'((cycle - first) / period) + 1;
  endfunction

  function int owed(int rank, longint cycle);
    return ticks(rank, cycle) - refs[rank];
  endfunction

  virtual function void command(tdmc_dram_cmd cmd);
    longint cycle = longint'(cmd.nck) / 4;
    int     r     = cmd.rank;
    // A REF between the end of initialization and start() still counts
    if (!enabled[r]) begin
      if (cmd.kind == DRAM_REF) early_refs[r].push_back(cycle);
      return;
    end
    case (cmd.kind)
      DRAM_REF: begin
        if (owed(r, cycle) > most_owed[r]) most_owed[r] = owed(r, cycle);
        refs[r]++;
      end

      // Every postponed refresh is paid before SRE
      DRAM_SRE: begin
        int due = owed(r, cycle - slack);
        sre_count[r]++;
        if (due > owed_at_sre[r]) owed_at_sre[r] = due;
        if (due > 0)
          errors.push_back($sformatf("rank %0d SRE at cycle %0d with %0d refreshes owed", r, cycle, due));
      end

      DRAM_SRX: begin
        origin[r] = cycle;
        refs[r]   = 0;
      end

      default: ;
    endcase
  endfunction

endclass
