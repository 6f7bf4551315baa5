// ============================================================================
// tdmc_ref_codec_pkg.sv : reference encoders, decoders and bus DBI
// ============================================================================
package tdmc_ref_codec_pkg;

  localparam int MODE_SECDED  = 0;
  localparam int MODE_BYTEINV = 1;
  localparam int MODE_WORDINV = 2;

  localparam int ST_OK        = 0;
  localparam int ST_CORRECTED = 1;
  localparam int ST_UNCORR    = 2;
  localparam int ST_CONTRA    = 3;

  // ==========================================================================
  // Code tables
  // ==========================================================================
  // Column tables kept apart from the RTL package on purpose
  localparam bit [7:0] HSIAO[64] = '{
    8'h07, 8'h0b, 8'h13, 8'h23, 8'h43, 8'h83, 8'h0d, 8'h15,
    8'h25, 8'h45, 8'h85, 8'h19, 8'h29, 8'h49, 8'h89, 8'h31,
    8'h51, 8'h91, 8'h61, 8'ha1, 8'hc1, 8'h0e, 8'h16, 8'h26,
    8'h46, 8'h86, 8'h1a, 8'h2a, 8'h4a, 8'h8a, 8'h32, 8'h52,
    8'h92, 8'h62, 8'ha2, 8'hc2, 8'h1c, 8'h2c, 8'h4c, 8'h8c,
    8'h34, 8'h54, 8'h94, 8'h64, 8'ha4, 8'hc4, 8'h38, 8'h58,
    8'h98, 8'h68, 8'ha8, 8'hc8, 8'h70, 8'hb0, 8'hd0, 8'he0,
    8'h1f, 8'h3e, 8'h7c, 8'hf8, 8'hf1, 8'he3, 8'hc7, 8'h8f
  };

  localparam bit [6:0] SEC[65] = '{
    7'h03, 7'h05, 7'h09, 7'h11, 7'h21, 7'h41, 7'h06, 7'h0a,
    7'h12, 7'h22, 7'h42, 7'h0c, 7'h14, 7'h24, 7'h44, 7'h18,
    7'h28, 7'h48, 7'h30, 7'h50, 7'h60, 7'h07, 7'h0b, 7'h13,
    7'h23, 7'h43, 7'h0d, 7'h15, 7'h25, 7'h45, 7'h19, 7'h29,
    7'h49, 7'h31, 7'h51, 7'h61, 7'h0e, 7'h16, 7'h26, 7'h46,
    7'h1a, 7'h2a, 7'h4a, 7'h32, 7'h52, 7'h62, 7'h1c, 7'h2c,
    7'h4c, 7'h34, 7'h54, 7'h64, 7'h38, 7'h58, 7'h68, 7'h70,
    7'h0f, 7'h17, 7'h27, 7'h47, 7'h1b, 7'h2b, 7'h4b, 7'h33,
    7'h53
  };

  // ==========================================================================
  // Beat results
  // ==========================================================================
  typedef struct {
    bit [63:0] data;
    int        status;
    bit [7:0]  syndrome;
  } beat_result_t;

  typedef struct {
    bit [511:0] data;
    int         status;
    int         beat;
    bit [7:0]   syndrome;
  } line_result_t;

  typedef struct {
    bit [71:0] bus;
    bit [8:0]  dbi_n;
  } bus_beat_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic int ones8(bit [7:0] value);
    int count = 0;
    for (int i = 0; i < 8; i++) count += int'(value[i]);
    return count;
  endfunction

  function automatic int ones64(bit [63:0] value);
    int count = 0;
    for (int i = 0; i < 64; i++) count += int'(value[i]);
    return count;
  endfunction

  function automatic int weak8(bit [7:0] value, bit anti);
    return anti ? 8 - ones8(value) : ones8(value);
  endfunction

  function automatic int effective_mode(int mode);
    return mode == 3 ? MODE_SECDED : mode;
  endfunction

  function automatic int worse(int a, int b);
    return a > b ? a : b;
  endfunction

  function automatic string status_name(int status);
    case (status)
      ST_OK:        return "clean";
      ST_CORRECTED: return "corrected";
      ST_UNCORR:    return "uncorrectable";
      ST_CONTRA:    return "contradiction";
      default:      return "?";
    endcase
  endfunction

  function automatic bit [7:0] hsiao_check(bit [63:0] data);
    bit [7:0] check = '0;
    for (int j = 0; j < 64; j++) if (data[j]) check ^= HSIAO[j];
    return check;
  endfunction

  // Information bit 0 is the flag, bit 1 + j is stored data bit j
  function automatic bit [6:0] sec_check(bit [63:0] stored, bit flag);
    bit [6:0] check = flag ? SEC[0] : 7'h00;
    for (int j = 0; j < 64; j++) if (stored[j]) check ^= SEC[j+1];
    return check;
  endfunction

  // ==========================================================================
  // Encoders: data beat to the 72 stored bits
  // ==========================================================================
  function automatic bit [71:0] encode_beat(int mode, bit anti, bit [63:0] data);
    bit [63:0] stored = data;
    bit [7:0]  lane   = '0;
    case (effective_mode(mode))
      MODE_BYTEINV: begin
        for (int i = 0; i < 8; i++) begin
          if (weak8(data[i*8+:8], anti) > 4) begin
            stored[i*8+:8] = ~data[i*8+:8];
            lane[i]        = 1'b1;
          end
        end
      end
      MODE_WORDINV: begin
        int weak_count = anti ? 64 - ones64(data) : ones64(data);
        bit flag = weak_count > 32;
        if (flag) stored = ~data;
        lane = {sec_check(stored, flag), flag};
      end
      default: lane = hsiao_check(data);
    endcase
    return {lane, stored};
  endfunction

  function automatic bit [575:0] encode_line(int mode, bit anti, bit [511:0] data);
    bit [575:0] result;
    for (int b = 0; b < 8; b++) result[b*72+:72] = encode_beat(mode, anti, data[b*64+:64]);
    return result;
  endfunction

  // ==========================================================================
  // Bus and device DBI
  // ==========================================================================
  // DDR4 rule: a byte with more than four zeros goes out inverted with DBI_n 0
  function automatic void ddr4_dbi(bit [7:0] value, output bit [7:0] bus, output bit dbi_n);
    if (8 - ones8(value) > 4) begin
      bus   = ~value;
      dbi_n = 1'b0;
    end else begin
      bus   = value;
      dbi_n = 1'b1;
    end
  endfunction

  function automatic bus_beat_t write_bus(int mode, bit anti, bit [71:0] stored, bit dbi_on);
    bus_beat_t result;
    result.bus   = stored;
    result.dbi_n = '1;
    if (!dbi_on) return result;
    for (int l = 0; l < 9; l++) begin
      if (l < 8 && effective_mode(mode) != MODE_SECDED) begin
        result.dbi_n[l]       = anti;
        result.bus[l*8+:8]    = anti ? stored[l*8+:8] : ~stored[l*8+:8];
      end else ddr4_dbi(stored[l*8+:8], result.bus[l*8+:8], result.dbi_n[l]);
    end
    return result;
  endfunction

  function automatic bit [71:0] device_store(bus_beat_t beat, bit dbi_on);
    bit [71:0] stored = beat.bus;
    if (dbi_on)
      for (int l = 0; l < 9; l++) if (!beat.dbi_n[l]) stored[l*8+:8] = ~beat.bus[l*8+:8];
    return stored;
  endfunction

  function automatic bus_beat_t device_read(bit [71:0] stored, bit dbi_on);
    bus_beat_t result;
    result.bus   = stored;
    result.dbi_n = '1;
    if (dbi_on) for (int l = 0; l < 9; l++) ddr4_dbi(stored[l*8+:8], result.bus[l*8+:8], result.dbi_n[l]);
    return result;
  endfunction

  // ==========================================================================
  // Decoders: read bus to data and status
  // ==========================================================================
  function automatic beat_result_t decode_secded(bit [71:0] stored);
    beat_result_t result;
    bit [7:0]     syndrome = stored[71:64] ^ hsiao_check(stored[63:0]);
    result.data     = stored[63:0];
    result.syndrome = syndrome;
    result.status   = ST_OK;
    if (syndrome == 0) return result;
    if (ones8(syndrome) == 1) begin
      result.status = ST_CORRECTED;
      return result;
    end
    for (int j = 0; j < 64; j++) begin
      if (syndrome == HSIAO[j]) begin
        result.data[j] = ~result.data[j];
        result.status  = ST_CORRECTED;
        return result;
      end
    end
    result.status = ST_UNCORR;
    return result;
  endfunction

  function automatic beat_result_t decode_wordinv(bit [71:0] stored);
    beat_result_t result;
    bit [63:0]    data     = stored[63:0];
    bit           flag     = stored[64];
    bit [6:0]     syndrome = stored[71:65] ^ sec_check(data, flag);
    result.syndrome = {1'b0, syndrome};
    result.status   = ST_OK;
    if (syndrome != 0) begin
      result.status = ST_UNCORR;
      if (ones8({1'b0, syndrome}) == 1) result.status = ST_CORRECTED;
      else begin
        for (int i = 0; i < 65; i++) begin
          if (syndrome == SEC[i]) begin
            if (i == 0) flag = ~flag;
            else data[i-1] = ~data[i-1];
            result.status = ST_CORRECTED;
            break;
          end
        end
      end
    end
    result.data = flag ? ~data : data;
    return result;
  endfunction

  // Per-byte inversion reads the data lanes as they come off the bus, because
  // the read DBI_n pin is part of the code
  function automatic beat_result_t decode_byteinv(bus_beat_t beat, bit anti, bit dbi_on);
    beat_result_t result;
    bit [7:0]     flags;
    bit [7:0]     contra = '0;
    flags = dbi_on && !beat.dbi_n[8] ? ~beat.bus[71:64] : beat.bus[71:64];
    for (int i = 0; i < 8; i++) begin
      bit [7:0] bus_byte = beat.bus[i*8+:8];
      bit       dbi_n    = beat.dbi_n[i];
      if (dbi_on) begin
        if (!anti && dbi_n && ones8(bus_byte) > 4) contra[i] = 1'b1;
        if (anti && !dbi_n) contra[i] = 1'b1;
      end else begin
        // The device would have driven the inverse of a true-cell byte
        dbi_n    = anti;
        bus_byte = anti ? bus_byte : ~bus_byte;
      end
      result.data[i*8+:8] = (flags[i] ^ dbi_n) ? bus_byte : ~bus_byte;
    end
    result.syndrome = contra;
    result.status   = contra != 0 ? ST_CONTRA : ST_OK;
    return result;
  endfunction

  function automatic beat_result_t decode_beat(int mode, bit anti, bus_beat_t beat, bit dbi_on);
    bit [71:0] stored = dbi_on ? device_store(beat, 1'b1) : beat.bus;
    case (effective_mode(mode))
      MODE_BYTEINV: return decode_byteinv(beat, anti, dbi_on);
      MODE_WORDINV: return decode_wordinv(stored);
      default:      return decode_secded(stored);
    endcase
  endfunction

  // Stored bits as the read path sees them after the device and the bus
  function automatic beat_result_t read_beat(int mode, bit anti, bit [71:0] stored, bit dbi_on);
    return decode_beat(mode, anti, device_read(stored, dbi_on), dbi_on);
  endfunction

  function automatic line_result_t read_line(int mode, bit anti, bit [575:0] stored, bit dbi_on);
    line_result_t result;
    result.status   = ST_OK;
    result.beat     = 0;
    result.syndrome = '0;
    for (int b = 0; b < 8; b++) begin
      beat_result_t beat = read_beat(mode, anti, stored[b*72+:72], dbi_on);
      result.data[b*64+:64] = beat.data;
      if (beat.status > result.status) begin
        result.status   = beat.status;
        result.beat     = b;
        result.syndrome = beat.syndrome;
      end
    end
    return result;
  endfunction

endpackage
