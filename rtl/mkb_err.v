// Side state, AER and error messages

`include "mkb_defs.vh"

module mkb_err #(
    /* verilator lint_off UNUSEDPARAM */
    // Names the instance only, both sides behave the same
    parameter SIDE = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       link_up,
    input  wire                       hot_reset,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the enables and the usability fields are read
    input  wire [    `MKB_FCFG_W-1:0] fcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       flush_busy,
    input  wire                       func_reset,
    output wire                       down,
    output wire                       usable,
    output wire                       peer_event,
    output wire                       error_event,
    input  wire                       s_aer_valid,
    input  wire                       s_aer_write,
    input  wire [                3:0] s_aer_addr,
    input  wire [                3:0] s_aer_be,
    input  wire [               31:0] s_aer_wdata,
    output wire [               31:0] m_aer_rdata,
    /* verilator lint_off UNUSEDSIGNAL */
    // Events without an AER bit are only counted
    input  wire [     `MKB_EVT_N-1:0] s_evt,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [     `MKB_REJ_N-1:0] s_reject,
    input  wire                       s_log_valid,
    input  wire [`MKB_LOG_CODE_W-1:0] s_log_code,
    input  wire [     `MKB_HDR_W-1:0] s_log_hdr,
    input  wire                       s_log_old,
    input  wire [`MKB_LOG_CODE_W-1:0] s_log_last_code,
    input  wire [     `MKB_HDR_W-1:0] s_log_last_hdr,
    input  wire                       s_log_last_old,
    output wire                       m_status_cor,
    output wire                       m_status_nonfatal,
    output wire                       m_status_fatal,
    output wire                       m_status_serr,
    output wire                       m_msg_valid,
    input  wire                       m_msg_ready,
    output wire [                7:0] m_msg_code
);

  // AER register DW offsets from 100h
  localparam [3:0] REG_AER_CAP = 4'h0;
  localparam [3:0] REG_UNCOR_STATUS = 4'h1;
  localparam [3:0] REG_UNCOR_MASK = 4'h2;
  localparam [3:0] REG_UNCOR_SEVERITY = 4'h3;
  localparam [3:0] REG_CORR_STATUS = 4'h4;
  localparam [3:0] REG_CORR_MASK = 4'h5;
  localparam [3:0] REG_AER_CTL = 4'h6;
  localparam [3:0] REG_HEADER_LOG0 = 4'h7;
  localparam [3:0] REG_HEADER_LOG1 = 4'h8;
  localparam [3:0] REG_HEADER_LOG2 = 4'h9;
  localparam [3:0] REG_HEADER_LOG3 = 4'ha;

  localparam [31:0] AER_CAP_WORD = 32'h0002_0001;

  // Implemented bits and reset values
  localparam [31:0] UNCOR_IMPL = 32'h0057_d000;
  localparam [31:0] UNCOR_CONTROL_IMPL = 32'h0057_f030;
  localparam [31:0] UNCOR_MASK_RESET = 32'h0040_0000;
  localparam [31:0] UNCOR_SEVERITY_RESET = 32'h0046_2030;
  localparam [31:0] CORR_IMPL = 32'h0000_6000;
  localparam [31:0] CORR_CONTROL_IMPL = 32'h0000_6000;
  localparam [31:0] CORR_MASK_RESET = 32'h0000_6000;

  // Status bit positions
  localparam [4:0] UNC_POISONED = 5'd12;
  localparam [4:0] UNC_CPL_TIMEOUT = 5'd14;
  localparam [4:0] UNC_COMPLETER_ABORT = 5'd15;
  localparam [4:0] UNC_UNEXP_CPL = 5'd16;
  localparam [4:0] UNC_RX_OVERFLOW = 5'd17;
  localparam [4:0] UNC_MALFORMED = 5'd18;
  localparam [4:0] UNC_UNSUPPORTED = 5'd20;
  localparam [4:0] UNC_INTERNAL = 5'd22;
  localparam [4:0] COR_ADVISORY = 5'd13;
  localparam [4:0] COR_INTERNAL = 5'd14;

  // Message kinds, also the order in which waiting messages leave
  localparam KIND_N = 3;
  localparam KIND_FATAL = 0;
  localparam KIND_NONFATAL = 1;
  localparam KIND_COR = 2;

  // Follow the link during reset too, so a side whose link is already up
  // takes traffic in the first cycle after reset
  wire down_next = !link_up || hot_reset;
  reg  down_reg;

  always @(posedge clk) begin
    down_reg <= down_next;
  end

  // Hold usable off after a down until the function vector shows the reset function, because
  // the vector reaches this unit two cycles after the function itself was reset. A function in
  // D3hot issues no requests, so it counts as one with Bus Master Enable clear.
  wire function_enabled = fcfg[`MKB_FC_BME] && fcfg[`MKB_FC_BUS_VALID] && !fcfg[`MKB_FC_D3HOT];
  reg  rearm_reg;
  reg  usable_reg;
  wire rearm_next = down_next || (rearm_reg && function_enabled);
  wire usable_next = !down_next && !rearm_reg && function_enabled && !flush_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      rearm_reg  <= 1'b1;
      usable_reg <= 1'b0;
    end else begin
      rearm_reg  <= rearm_next;
      usable_reg <= usable_next;
    end
  end

  // Peer-link event on down, on up and on becoming usable
  reg peer_event_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      peer_event_reg <= 1'b0;
    end else begin
      peer_event_reg <= (down_next != down_reg) || (usable_next && !usable_reg);
    end
  end

  assign down = down_reg;
  assign usable = usable_reg;
  assign peer_event = peer_event_reg;

  // Keep the side silent from its down event until the reset function vector has arrived
  // Requests of the old link still raise errors under the old reporting enables while they are
  // committed. Their messages and error events are dropped here, two cycles past the function
  // reset, because that is when the vector shows the reset enables. A function reset in the
  // cycle a new down starts still belongs to the previous down, so it is not taken as this
  // down's reset.
  reg  quiet_reg;
  reg  reset_seen_reg;
  wire silent = down_next || quiet_reg;
  wire down_starts = down_next && !down_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_reg <= 1'b0;
      reset_seen_reg <= 1'b0;
    end else begin
      quiet_reg <= down_next || (quiet_reg && !reset_seen_reg);
      reset_seen_reg <= func_reset && !down_starts;
    end
  end

  // Merge written bytes
  wire [31:0] byte_mask = {{8{s_aer_be[3]}}, {8{s_aer_be[2]}}, {8{s_aer_be[1]}}, {8{s_aer_be[0]}}};
  wire [31:0] write_bits = s_aer_wdata & byte_mask;

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] mask;
    begin
      merge = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  // Map a log code to its uncorrectable status bit
  function [5:0] log_bit;
    input [`MKB_LOG_CODE_W-1:0] code;
    begin
      case (code)
        `MKB_EVT_RX_MALFORMED: log_bit = {1'b1, UNC_MALFORMED};
        `MKB_EVT_RX_OVERFLOW: log_bit = {1'b1, UNC_RX_OVERFLOW};
        `MKB_EVT_HDR_PARITY: log_bit = {1'b1, UNC_INTERNAL};
        `MKB_EVT_UR: log_bit = {1'b1, UNC_UNSUPPORTED};
        `MKB_EVT_CA: log_bit = {1'b1, UNC_COMPLETER_ABORT};
        `MKB_EVT_BAR0_DROP: log_bit = {1'b1, UNC_COMPLETER_ABORT};
        `MKB_EVT_ECC_UNCOR: log_bit = {1'b1, UNC_INTERNAL};
        `MKB_EVT_CPL_UNEXP: log_bit = {1'b1, UNC_UNEXP_CPL};
        `MKB_EVT_CPL_TIMEOUT: log_bit = {1'b1, UNC_CPL_TIMEOUT};
        `MKB_EVT_RX_POISONED: log_bit = {1'b1, UNC_POISONED};
        default: log_bit = 6'd0;
      endcase
    end
  endfunction

  reg [31:0] uncor_status_reg;
  reg [31:0] uncor_mask_reg;
  reg [31:0] uncor_severity_reg;
  reg [31:0] corr_status_reg;
  reg [31:0] corr_mask_reg;
  reg [4:0] first_error_reg;
  reg [127:0] header_log_reg;

  // Split UR and CA into advisory and plain
  // A UR or CA of a non-posted request is advisory unless its severity makes it fatal. One of a
  // posted request, a BAR0 write of a wrong size included, is always reported by its severity.
  wire ur_advisory = s_reject[`MKB_REJ_UR_NP] && !uncor_severity_reg[UNC_UNSUPPORTED];
  wire ca_advisory = s_reject[`MKB_REJ_CA_NP] && !uncor_severity_reg[UNC_COMPLETER_ABORT];
  wire ur_plain = s_reject[`MKB_REJ_UR_P] ||
      (s_reject[`MKB_REJ_UR_NP] && uncor_severity_reg[UNC_UNSUPPORTED]);
  wire ca_plain = s_reject[`MKB_REJ_CA_P] || s_evt[`MKB_EVT_BAR0_DROP] ||
      (s_reject[`MKB_REJ_CA_NP] && uncor_severity_reg[UNC_COMPLETER_ABORT]);
  wire advisory_open = !corr_mask_reg[COR_ADVISORY];

  // Error events of this side
  reg [31:0] uncor_plain;
  reg [31:0] uncor_advisory;
  reg [31:0] uncor_set;
  reg [31:0] corr_set;

  always @(*) begin
    uncor_plain = 32'd0;
    uncor_plain[UNC_MALFORMED] = s_evt[`MKB_EVT_RX_MALFORMED];
    uncor_plain[UNC_RX_OVERFLOW] = s_evt[`MKB_EVT_RX_OVERFLOW];
    uncor_plain[UNC_INTERNAL] = s_evt[`MKB_EVT_HDR_PARITY] || s_evt[`MKB_EVT_ECC_UNCOR];
    uncor_plain[UNC_UNSUPPORTED] = ur_plain;
    uncor_plain[UNC_COMPLETER_ABORT] = ca_plain;
    uncor_plain[UNC_UNEXP_CPL] = s_evt[`MKB_EVT_CPL_UNEXP];
    uncor_plain[UNC_CPL_TIMEOUT] = s_evt[`MKB_EVT_CPL_TIMEOUT];
    uncor_plain[UNC_POISONED] = s_evt[`MKB_EVT_RX_POISONED];
    uncor_advisory = 32'd0;
    uncor_advisory[UNC_UNSUPPORTED] = ur_advisory;
    uncor_advisory[UNC_COMPLETER_ABORT] = ca_advisory;
    uncor_set = uncor_plain | (advisory_open ? uncor_advisory : 32'd0);
    corr_set = 32'd0;
    corr_set[COR_ADVISORY] = ur_advisory || ca_advisory;
    corr_set[COR_INTERNAL] = s_evt[`MKB_EVT_ECC_COR];
  end

  // Device Status pulses ignore the masks
  assign m_status_cor = |corr_set;
  assign m_status_nonfatal = |(uncor_plain & ~uncor_severity_reg);
  assign m_status_fatal = |(uncor_plain & uncor_severity_reg);

  // Register writes
  wire write = s_aer_valid && s_aer_write;
  wire write_uncor_status = write && (s_aer_addr == REG_UNCOR_STATUS);
  wire write_uncor_mask = write && (s_aer_addr == REG_UNCOR_MASK);
  wire write_uncor_severity = write && (s_aer_addr == REG_UNCOR_SEVERITY);
  wire write_corr_status = write && (s_aer_addr == REG_CORR_STATUS);
  wire write_corr_mask = write && (s_aer_addr == REG_CORR_MASK);

  wire [31:0] uncor_clear = write_uncor_status ? (write_bits & UNCOR_IMPL) : 32'd0;
  wire [31:0] corr_clear = write_corr_status ? (write_bits & CORR_IMPL) : 32'd0;

  // Log entries of the previous cycle
  reg previous_valid_reg;
  reg [`MKB_LOG_CODE_W-1:0] previous_code_reg;
  reg [`MKB_LOG_CODE_W-1:0] previous_last_code_reg;
  reg [`MKB_HDR_W-1:0] previous_hdr_reg;
  reg [`MKB_HDR_W-1:0] previous_last_hdr_reg;
  reg previous_old_reg;
  reg previous_last_old_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      previous_valid_reg <= 1'b0;
      previous_old_reg <= 1'b0;
      previous_last_old_reg <= 1'b0;
    end else begin
      previous_valid_reg <= s_log_valid;
      previous_old_reg <= s_log_old;
      previous_last_old_reg <= s_log_last_old;
    end
    previous_code_reg <= s_log_code;
    previous_last_code_reg <= s_log_last_code;
    previous_hdr_reg <= s_log_hdr;
    previous_last_hdr_reg <= s_log_last_hdr;
  end

  // A status clear in this cycle frees the pointer before new errors are looked at
  wire [31:0] uncor_kept = uncor_status_reg & ~uncor_clear;
  wire [31:0] corr_kept = corr_status_reg & ~corr_clear;
  wire first_error_free = !uncor_kept[first_error_reg];
  wire [31:0] uncor_new = uncor_set & ~uncor_kept & ~uncor_mask_reg;
  wire [31:0] corr_new = corr_set & ~corr_kept & ~corr_mask_reg;

  // Pick the lowest newly set bit
  reg [4:0] new_position;
  reg new_found;
  integer bit_index;

  always @(*) begin
    new_position = 5'd0;
    new_found = 1'b0;
    for (bit_index = 31; bit_index >= 0; bit_index = bit_index - 1) begin
      if (uncor_new[bit_index]) begin
        new_position = bit_index[4:0];
        new_found = 1'b1;
      end
    end
  end

  wire take_pointer = first_error_free && new_found;

  // Find a header for that bit in this cycle's logs, then in the previous cycle's
  // Skip the log of a posted write received before the last function reset, because its error
  // never reaches this unit and a later error of the same kind must not take its header.
  wire [5:0] new_target = {1'b1, new_position};
  wire header_now = s_log_valid && !s_log_old && (log_bit(s_log_code) == new_target);
  wire header_now_last = s_log_valid && !s_log_last_old &&
      (log_bit(s_log_last_code) == new_target);
  wire header_previous = previous_valid_reg && !previous_old_reg &&
      (log_bit(previous_code_reg) == new_target);
  wire header_previous_last = previous_valid_reg && !previous_last_old_reg &&
      (log_bit(previous_last_code_reg) == new_target);
  wire take_header = take_pointer &&
      (header_now || header_now_last || header_previous || header_previous_last);
  wire [`MKB_HDR_W-1:0] header_next = header_now ? s_log_hdr : header_now_last ? s_log_last_hdr :
      header_previous ? previous_hdr_reg : previous_last_hdr_reg;

  // Sticky AER state, cleared by rst_n only
  always @(posedge clk) begin
    if (!rst_n) begin
      uncor_status_reg <= 32'd0;
      uncor_mask_reg <= UNCOR_MASK_RESET;
      uncor_severity_reg <= UNCOR_SEVERITY_RESET;
      corr_status_reg <= 32'd0;
      corr_mask_reg <= CORR_MASK_RESET;
      first_error_reg <= 5'd0;
      header_log_reg <= 128'd0;
    end else begin
      uncor_status_reg <= uncor_kept | uncor_set;
      corr_status_reg  <= corr_kept | corr_set;
      if (write_uncor_mask) begin
        uncor_mask_reg <= merge(uncor_mask_reg, s_aer_wdata, byte_mask & UNCOR_CONTROL_IMPL);
      end
      if (write_uncor_severity) begin
        uncor_severity_reg <=
            merge(uncor_severity_reg, s_aer_wdata, byte_mask & UNCOR_CONTROL_IMPL);
      end
      if (write_corr_mask) begin
        corr_mask_reg <= merge(corr_mask_reg, s_aer_wdata, byte_mask & CORR_CONTROL_IMPL);
      end
      if (take_pointer) begin
        first_error_reg <= new_position;
      end
      if (take_header) begin
        header_log_reg <= header_next;
      end
    end
  end

  // Error summary event for the vector map
  reg error_event_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      error_event_reg <= 1'b0;
    end else begin
      error_event_reg <= !silent && |{uncor_new, corr_new};
    end
  end

  assign error_event = error_event_reg;

  // Read data
  reg [31:0] rd_data_reg;

  always @(posedge clk) begin
    if (s_aer_valid) begin
      case (s_aer_addr)
        REG_AER_CAP: rd_data_reg <= AER_CAP_WORD;
        REG_UNCOR_STATUS: rd_data_reg <= uncor_status_reg;
        REG_UNCOR_MASK: rd_data_reg <= uncor_mask_reg;
        REG_UNCOR_SEVERITY: rd_data_reg <= uncor_severity_reg;
        REG_CORR_STATUS: rd_data_reg <= corr_status_reg;
        REG_CORR_MASK: rd_data_reg <= corr_mask_reg;
        REG_AER_CTL: rd_data_reg <= {27'd0, first_error_reg};
        REG_HEADER_LOG0: rd_data_reg <= header_log_reg[31:0];
        REG_HEADER_LOG1: rd_data_reg <= header_log_reg[63:32];
        REG_HEADER_LOG2: rd_data_reg <= header_log_reg[95:64];
        REG_HEADER_LOG3: rd_data_reg <= header_log_reg[127:96];
        default: rd_data_reg <= 32'd0;
      endcase
    end
  end

  assign m_aer_rdata = rd_data_reg;

  // Unmasked errors per message kind, when reporting is enabled
  // A plain UR also needs Unsupported Request Reporting Enable unless SERR# Enable is set, and an
  // advisory UR needs it whatever SERR# Enable says.
  wire serr_enable = fcfg[`MKB_FC_SERR_EN];
  wire ur_enable = fcfg[`MKB_FC_UR_REP];
  wire [31:0] plain_unmasked = uncor_plain & ~uncor_mask_reg;
  wire [31:0] fatal_unmasked = plain_unmasked & uncor_severity_reg;
  wire [31:0] nonfatal_unmasked = plain_unmasked & ~uncor_severity_reg;
  wire [31:0] ur_only = 32'd1 << UNC_UNSUPPORTED;
  wire [31:0] corr_unmasked = corr_set & ~corr_mask_reg;
  wire advisory_report = advisory_open && (ca_advisory || (ur_advisory && ur_enable));
  wire [KIND_N-1:0] raise;

  assign raise[KIND_FATAL] =
      (|(fatal_unmasked & ~ur_only) && (fcfg[`MKB_FC_FATAL_REP] || serr_enable)) ||
      (fatal_unmasked[UNC_UNSUPPORTED] && (serr_enable || (ur_enable && fcfg[`MKB_FC_FATAL_REP])));
  assign raise[KIND_NONFATAL] =
      (|(nonfatal_unmasked & ~ur_only) && (fcfg[`MKB_FC_NF_REP] || serr_enable)) ||
      (nonfatal_unmasked[UNC_UNSUPPORTED] && (serr_enable || (ur_enable && fcfg[`MKB_FC_NF_REP])));
  assign raise[KIND_COR] = fcfg[`MKB_FC_COR_REP] &&
      (|(corr_unmasked & ~(32'd1 << COR_ADVISORY)) || advisory_report);

  // One message per kind waits, pending or offered. An error of a kind that waits is merged into
  // it, and one that meets the handshake of its kind starts a new message.
  reg [KIND_N-1:0] pending_reg;
  reg [KIND_N-1:0] pending_next;
  reg msg_valid_reg;
  reg [KIND_N-1:0] msg_kind_reg;
  reg [KIND_N-1:0] load_kind;

  wire handshake = msg_valid_reg && m_msg_ready;
  wire slot_free = !msg_valid_reg || handshake;
  wire [KIND_N-1:0] offered = (msg_valid_reg && !handshake) ? msg_kind_reg : {KIND_N{1'b0}};

  // Fatal first, then non-fatal, then correctable
  always @(*) begin
    load_kind = {KIND_N{1'b0}};
    if (slot_free) begin
      if (pending_reg[KIND_FATAL]) begin
        load_kind[KIND_FATAL] = 1'b1;
      end else if (pending_reg[KIND_NONFATAL]) begin
        load_kind[KIND_NONFATAL] = 1'b1;
      end else if (pending_reg[KIND_COR]) begin
        load_kind[KIND_COR] = 1'b1;
      end
    end
    pending_next = (pending_reg & ~load_kind) | (raise & ~pending_reg & ~offered);
  end

  // Drop every waiting message and raise none while silent
  always @(posedge clk) begin
    if (!rst_n || silent) begin
      pending_reg   <= {KIND_N{1'b0}};
      msg_valid_reg <= 1'b0;
      msg_kind_reg  <= {KIND_N{1'b0}};
    end else begin
      pending_reg <= pending_next;
      if (slot_free) begin
        msg_valid_reg <= |load_kind;
        msg_kind_reg  <= load_kind;
      end
    end
  end

  assign m_msg_valid = msg_valid_reg;

  // Flag each ERR_FATAL or ERR_NONFATAL taken while SERR# Enable is set
  reg serr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      serr_reg <= 1'b0;
    end else begin
      serr_reg <= handshake && !msg_kind_reg[KIND_COR] && serr_enable && !silent;
    end
  end

  assign m_status_serr = serr_reg;
  assign m_msg_code = msg_kind_reg[KIND_FATAL] ? `MKB_MSG_ERR_FATAL :
      msg_kind_reg[KIND_NONFATAL] ? `MKB_MSG_ERR_NONFATAL : `MKB_MSG_ERR_COR;

endmodule
