// Cycle model of the error unit

package mkb_err_model_pkg;

  localparam int KIND_FATAL = 0;
  localparam int KIND_NONFATAL = 1;
  localparam int KIND_COR = 2;
  localparam int KIND_NONE = -1;

  localparam bit [7:0] CODE_COR = 8'h30;
  localparam bit [7:0] CODE_NONFATAL = 8'h31;
  localparam bit [7:0] CODE_FATAL = 8'h33;

  // Status bits that software can clear, and mask or severity bits it can write
  localparam bit [31:0] UNCOR_WRITABLE = 32'h0057_d000;
  localparam bit [31:0] UNCOR_CONTROL = 32'h0057_f030;
  localparam bit [31:0] CORR_WRITABLE = 32'h0000_6000;
  localparam bit [31:0] CORR_CONTROL = 32'h0000_6000;
  localparam bit [31:0] UNCOR_MASK_RESET = 32'h0040_0000;
  localparam bit [31:0] UNCOR_SEVERITY_RESET = 32'h0046_2030;
  localparam bit [31:0] CORR_MASK_RESET = 32'h0000_6000;

  // UR and CA inputs by request kind
  localparam int REJECT_UR_NP = 0;
  localparam int REJECT_CA_NP = 1;
  localparam int REJECT_UR_P = 2;
  localparam int REJECT_CA_P = 3;

  localparam int BIT_UR = 20;
  localparam int BIT_CA = 15;
  localparam int BIT_ADVISORY = 13;

  // Uncorrectable status bit of a log code, -1 for none
  function automatic int uncor_bit(int event_index);
    case (event_index)
      0: return 18;  // Malformed TLP
      2: return 17;  // Receiver Overflow
      3: return 22;  // header parity
      4: return 20;  // Unsupported Request
      5: return 15;  // Completer Abort
      7: return 15;  // BAR0 write of a wrong size
      9: return 22;  // uncorrectable buffer error
      11: return 16;  // Unexpected Completion
      12: return 14;  // Completion Timeout
      14: return 12;  // Poisoned TLP Received
      default: return -1;
    endcase
  endfunction

  // Correctable status bit of an event index, -1 for none
  function automatic int corr_bit(int event_index);
    return (event_index == 8) ? 14 : -1;
  endfunction

  function automatic bit [7:0] kind_code(int kind);
    case (kind)
      KIND_FATAL: return CODE_FATAL;
      KIND_NONFATAL: return CODE_NONFATAL;
      default: return CODE_COR;
    endcase
  endfunction

  // Inputs of one cycle
  typedef struct {
    bit rst_n;
    bit link_up;
    bit hot_reset;
    bit bme;
    bit bus_valid;
    bit d3hot;
    bit serr_en;
    bit cor_rep;
    bit nf_rep;
    bit fatal_rep;
    bit ur_rep;
    bit flush_busy;
    bit func_reset;
    bit aer_valid;
    bit aer_write;
    bit [3:0] aer_addr;
    bit [3:0] aer_be;
    bit [31:0] aer_wdata;
    bit [15:0] evt;
    bit [3:0] reject;
    bit log_valid;
    bit [3:0] log_code;
    bit [127:0] log_hdr;
    bit log_old;
    bit [3:0] log_last_code;
    bit [127:0] log_last_hdr;
    bit log_last_old;
    bit msg_ready;
  } stim_t;

  class err_model;
    // Registered outputs
    bit down;
    bit usable;
    bit peer_event;
    bit error_event;
    bit msg_valid;
    int msg_kind;
    bit system_error;
    bit [31:0] read_data;
    bit read_known;

    // Internal state
    bit waiting_for_reset;
    bit rearm;
    bit quiet;
    bit reset_seen;
    bit [31:0] uncor_status;
    bit [31:0] uncor_mask;
    bit [31:0] uncor_severity;
    bit [31:0] corr_status;
    bit [31:0] corr_mask;
    int first_error;
    bit [127:0] header_log;
    bit previous_valid;
    bit previous_old[2];
    bit [3:0] previous_code[2];
    bit [127:0] previous_hdr[2];
    bit pending[3];

    // Events of the last step, for coverage and directed checks
    bit sent;
    int sent_kind;
    int merged;
    int dropped_by_down;

    function new();
      read_known = 0;
      waiting_for_reset = 1;
    endfunction

    function automatic bit [31:0] byte_mask(bit [3:0] be);
      bit [31:0] mask = 0;
      for (int i = 0; i < 4; i++) if (be[i]) mask[8*i+:8] = 8'hff;
      return mask;
    endfunction

    // Status bits of one cycle's events, split into those reported by severity and advisory ones
    function automatic void sets(bit [15:0] evt, bit [3:0] reject, output bit [31:0] plain,
                                 output bit [31:0] advisory, output bit [31:0] corr);
      plain = 0;
      advisory = 0;
      corr = 0;
      for (int e = 0; e < 16; e++) begin
        if (e == 4 || e == 5) continue;
        if (evt[e] && uncor_bit(e) >= 0) plain[uncor_bit(e)] = 1;
        if (evt[e] && corr_bit(e) >= 0) corr[corr_bit(e)] = 1;
      end
      if (reject[REJECT_UR_P]) plain[BIT_UR] = 1;
      if (reject[REJECT_CA_P]) plain[BIT_CA] = 1;
      if (reject[REJECT_UR_NP]) begin
        if (uncor_severity[BIT_UR]) plain[BIT_UR] = 1;
        else advisory[BIT_UR] = 1;
      end
      if (reject[REJECT_CA_NP]) begin
        if (uncor_severity[BIT_CA]) plain[BIT_CA] = 1;
        else advisory[BIT_CA] = 1;
      end
      if (advisory != 0) corr[BIT_ADVISORY] = 1;
    endfunction

    // Device Status pulses for this cycle's events
    function automatic void status(bit [15:0] evt, bit [3:0] reject, output bit cor,
                                   output bit nonfatal, output bit fatal);
      bit [31:0] plain;
      bit [31:0] advisory;
      bit [31:0] corr;
      sets(evt, reject, plain, advisory, corr);
      cor = (corr != 0);
      nonfatal = ((plain & ~uncor_severity) != 0);
      fatal = ((plain & uncor_severity) != 0);
    endfunction

    function automatic bit [31:0] register(bit [3:0] address);
      case (address)
        0: return 32'h0002_0001;
        1: return uncor_status;
        2: return uncor_mask;
        3: return uncor_severity;
        4: return corr_status;
        5: return corr_mask;
        6: return 32'(first_error);
        7: return header_log[31:0];
        8: return header_log[63:32];
        9: return header_log[95:64];
        10: return header_log[127:96];
        default: return 0;
      endcase
    endfunction

    function void step(stim_t in);
      bit down_now = !in.link_up || in.hot_reset;
      bit enabled = in.bme && in.bus_valid && !in.d3hot;
      bit usable_next;
      bit [31:0] uncor;
      bit [31:0] plain;
      bit [31:0] advisory;
      bit [31:0] corr;
      bit advisory_open = !corr_mask[BIT_ADVISORY];
      bit [31:0] plain_open;
      bit [31:0] uncor_clear = 0;
      bit [31:0] corr_clear = 0;
      bit [31:0] uncor_kept;
      bit [31:0] corr_kept;
      bit [31:0] uncor_new;
      bit [31:0] corr_new;
      bit raise[3];
      bit [31:0] wbits = in.aer_wdata & byte_mask(in.aer_be);
      bit [31:0] wmask = byte_mask(in.aer_be);
      bit accepted;
      int load;
      bit [31:0] mask_next;
      bit [31:0] severity_next;
      bit [31:0] corr_mask_next;
      bit rearm_next;
      bit silent;

      sent = 0;
      sent_kind = KIND_NONE;
      merged = 0;
      dropped_by_down = 0;

      // Read data is taken before this cycle's updates
      if (in.aer_valid) begin
        read_data  = register(in.aer_addr);
        read_known = 1;
      end

      if (!in.rst_n) begin
        down = down_now;
        waiting_for_reset = 0;
        rearm = 1;
        quiet = 0;
        reset_seen = 0;
        usable = 0;
        peer_event = 0;
        error_event = 0;
        uncor_status = 0;
        uncor_mask = UNCOR_MASK_RESET;
        uncor_severity = UNCOR_SEVERITY_RESET;
        corr_status = 0;
        corr_mask = CORR_MASK_RESET;
        first_error = 0;
        header_log = 0;
        previous_valid = 0;
        previous_old = '{0, 0};
        previous_code[0] = in.log_code;
        previous_code[1] = in.log_last_code;
        previous_hdr[0] = in.log_hdr;
        previous_hdr[1] = in.log_last_hdr;
        foreach (pending[k]) pending[k] = 0;
        msg_valid = 0;
        msg_kind  = KIND_NONE;
        system_error = 0;
        return;
      end

      // No message or error event toward the side from its down event until the function reset
      // has reached the function vector, two cycles after it is given
      silent = down_now || quiet;
      quiet = down_now || (quiet && !reset_seen);
      reset_seen = in.func_reset && !(down_now && !down);

      // Side state
      usable_next = !down_now && !rearm && enabled && !in.flush_busy;
      rearm_next = down_now || (rearm && enabled);
      peer_event = (down_now != down) || (usable_next && !usable);
      down = down_now;
      usable = usable_next;
      rearm = rearm_next;

      // Status bits set and cleared
      sets(in.evt, in.reject, plain, advisory, corr);
      uncor = plain | (advisory_open ? advisory : 0);
      if (in.aer_valid && in.aer_write && in.aer_addr == 1) uncor_clear = wbits & UNCOR_WRITABLE;
      if (in.aer_valid && in.aer_write && in.aer_addr == 4) corr_clear = wbits & CORR_WRITABLE;
      uncor_kept = uncor_status & ~uncor_clear;
      corr_kept = corr_status & ~corr_clear;
      uncor_new = uncor & ~uncor_kept & ~uncor_mask;
      corr_new = corr & ~corr_kept & ~corr_mask;
      error_event = !silent && ((uncor_new != 0) || (corr_new != 0));

      // First Error Pointer and header log
      if (!uncor_kept[first_error] && uncor_new != 0) begin
        int position = 0;
        bit [3:0] codes[4];
        bit [127:0] headers[4];
        bit usable_log[4];
        while (!uncor_new[position]) position++;
        first_error = position;
        codes = '{in.log_code, in.log_last_code, previous_code[0], previous_code[1]};
        headers = '{in.log_hdr, in.log_last_hdr, previous_hdr[0], previous_hdr[1]};
        // A log of a posted write from before the last function reset gives no header
        usable_log = '{in.log_valid && !in.log_old, in.log_valid && !in.log_last_old,
                       previous_valid && !previous_old[0], previous_valid && !previous_old[1]};
        for (int k = 0; k < 4; k++) begin
          if (usable_log[k] && uncor_bit(codes[k]) == position) begin
            header_log = headers[k];
            break;
          end
        end
      end
      previous_valid = in.log_valid;
      previous_old = '{in.log_old, in.log_last_old};
      previous_code[0] = in.log_code;
      previous_code[1] = in.log_last_code;
      previous_hdr[0] = in.log_hdr;
      previous_hdr[1] = in.log_last_hdr;

      // Messages raised this cycle, judged with the mask and severity before any write
      plain_open = plain & ~uncor_mask;
      raise[KIND_FATAL] = 0;
      raise[KIND_NONFATAL] = 0;
      for (int b = 0; b < 32; b++) begin
        bit ur_gate = (b != BIT_UR) || in.serr_en || in.ur_rep;
        if (plain_open[b] && uncor_severity[b] && ur_gate && (in.fatal_rep || in.serr_en))
          raise[KIND_FATAL] = 1;
        if (plain_open[b] && !uncor_severity[b] && ur_gate && (in.nf_rep || in.serr_en))
          raise[KIND_NONFATAL] = 1;
      end
      raise[KIND_COR] = in.cor_rep && (
          ((corr & ~corr_mask & ~(32'd1 << BIT_ADVISORY)) != 0) ||
          (advisory_open && (advisory[BIT_CA] || (advisory[BIT_UR] && in.ur_rep))));

      uncor_status = uncor_kept | uncor;
      corr_status = corr_kept | corr;
      mask_next = uncor_mask;
      severity_next = uncor_severity;
      corr_mask_next = corr_mask;
      if (in.aer_valid && in.aer_write) begin
        case (in.aer_addr)
          2: mask_next = (uncor_mask & ~(wmask & UNCOR_CONTROL)) | (wbits & UNCOR_CONTROL);
          3: severity_next = (uncor_severity & ~(wmask & UNCOR_CONTROL)) | (wbits & UNCOR_CONTROL);
          5: corr_mask_next = (corr_mask & ~(wmask & CORR_CONTROL)) | (wbits & CORR_CONTROL);
          default: ;
        endcase
      end
      uncor_mask = mask_next;
      uncor_severity = severity_next;
      corr_mask = corr_mask_next;

      // Message port
      accepted = msg_valid && in.msg_ready;
      if (accepted) begin
        sent = 1;
        sent_kind = msg_kind;
      end

      // Signaled System Error goes with an uncorrectable message sent under SERR# Enable
      system_error = accepted && msg_kind != KIND_COR && in.serr_en && !silent;
      if (silent) begin
        for (int k = 0; k < 3; k++) dropped_by_down += pending[k];
        dropped_by_down += (msg_valid && !accepted);
        foreach (pending[k]) pending[k] = 0;
        msg_valid = 0;
        msg_kind  = KIND_NONE;
        return;
      end
      load = KIND_NONE;
      if (!msg_valid || accepted) begin
        for (int k = 2; k >= 0; k--) if (pending[k]) load = k;
      end
      for (int k = 0; k < 3; k++) begin
        bit waiting_here = msg_valid && !accepted && msg_kind == k;
        bit pending_kept = pending[k] && load != k;
        if (raise[k] && (waiting_here || pending[k])) merged++;
        pending[k] = pending_kept || (raise[k] && !waiting_here && !pending[k]);
      end
      if (!msg_valid || accepted) begin
        msg_valid = (load != KIND_NONE);
        msg_kind  = load;
      end
    endfunction

  endclass

endpackage
