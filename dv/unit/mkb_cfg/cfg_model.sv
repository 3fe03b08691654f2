// Register model of the configuration unit

package mkb_cfg_model_pkg;

  // Uncorrectable and correctable AER bits raised by each event index
  function automatic int unsigned aer_uncor_bit(int unsigned event_index);
    case (event_index)
      0: return 18;  // Malformed TLP
      2: return 17;  // Receiver Overflow
      3: return 22;  // header parity, Uncorrectable Internal Error
      4: return 20;  // Unsupported Request
      5: return 15;  // Completer Abort
      7: return 15;  // BAR0 write of a wrong size, Completer Abort
      9: return 22;  // ECC uncorrectable, Uncorrectable Internal Error
      11: return 16;  // Unexpected Completion
      12: return 14;  // Completion Timeout
      14: return 12;  // Poisoned TLP Received
      default: return 0;
    endcase
  endfunction

  // A posted write received before its side's last function reset reports these events and its
  // log from the splitter. They are counted and logged only.
  localparam int POSTED_SOURCE = `MKB_EVT_SRC_SPLIT;
  localparam int POSTED_LOG_SOURCE = `MKB_LOG_SRC_SPLIT;
  localparam int REQUEST_SOURCE = `MKB_EVT_SRC_XLAT;

  function automatic bit old_write_event(int unsigned event_index);
    return event_index == 4 || event_index == 5 || event_index == 7 || event_index == 14;
  endfunction

  class cfg_model;
    // APB registers
    bit [31:0] vid_did[2];
    bit [31:0] subsys[2];
    bit [31:0] class_rev[2];
    bit [5:0] size1[2];
    bit [5:0] size2[2];
    bit [5:0] size4[2];
    bit [9:0] link_status[2];
    bit [31:0] cpl_timeout;
    bit [31:0] quarantine;
    bit [1:0] cpl_mode;

    // Counters and logs per side
    bit [31:0] counter[2][16];
    bit first_valid[2];
    bit last_valid[2];
    bit [3:0] first_code[2];
    bit [3:0] last_code[2];
    bit [127:0] first_hdr[2];
    bit [127:0] last_hdr[2];

    // Function state
    bit [15:0] command[2];
    bit target_abort[2];
    bit system_error[2];
    bit parity_error[2];
    bit [7:0] cache_line[2];
    bit [7:0] int_line[2];
    bit [31:0] bar_raw[2][6];
    bit [1:0] power_state[2];
    bit msix_enable[2];
    bit msix_mask[2];
    bit [15:0] dev_ctl[2];
    bit [3:0] dev_status[2];
    bit [15:0] link_ctl[2];
    bit [15:0] dev_ctl2[2];
    bit [9:0] power_limit[2];
    bit [7:0] bus[2];
    bit [4:0] device[2];
    bit bus_valid[2];

    // Sticky AER
    bit [31:0] uncor_status[2];
    bit [31:0] uncor_mask[2];
    bit [31:0] uncor_severity[2];
    bit [31:0] corr_status[2];
    bit [31:0] corr_mask[2];
    bit [4:0] first_error[2];
    bit [127:0] header_log[2];

    // BAR0 state and the table storage behind it
    bit [2:0] window_ctrl[2];
    bit [63:0] xlat2[2];
    bit [63:0] xlat4[2];
    bit [63:0] table_mem[2][512];

    // LO shadow per function and writer (0 APB A, 1 APB B, 2 the function's host)
    int shadow_register[2][3];
    bit [31:0] shadow_data[2][3];
    bit [3:0] shadow_be[2][3];

    // Logs of the previous cycle per side
    bit previous_valid[2];
    bit previous_old[2][2];
    bit [3:0] previous_code[2][2];
    bit [127:0] previous_hdr[2][2];

    bit link_up[2];
    bit flush_busy[2];

    // Doorbell registers behind the db bus, and occupancy words per direction
    bit [31:0] db_mem[2][4096];
    bit [31:0] occupancy[2][3];

    // Status bits that can be set and cleared, and mask and severity bits that can be written
    localparam bit [31:0] UNCOR_WRITABLE = 32'h0057_d000;
    localparam bit [31:0] UNCOR_CONTROL = 32'h0057_f030;
    localparam bit [31:0] CORR_WRITABLE = 32'h0000_6000;
    localparam bit [31:0] CORR_CONTROL = 32'h0000_6000;
    localparam int SHADOW_NONE = -1;
    localparam int SHADOW_XLAT2 = 1000;
    localparam int SHADOW_XLAT4 = 1001;

    function new();
      reset_all();
    endfunction

    function automatic bit [31:0] merge(bit [31:0] old_value, bit [31:0] new_value, bit [3:0] be);
      bit [31:0] result = old_value;
      for (int i = 0; i < 4; i++) if (be[i]) result[8*i+:8] = new_value[8*i+:8];
      return result;
    endfunction

    function void reset_all();
      for (int f = 0; f < 2; f++) begin
        vid_did[f] = 0;
        subsys[f] = 0;
        class_rev[f] = 0;
        size1[f] = 0;
        size2[f] = 0;
        size4[f] = 0;
        link_status[f] = 0;
        for (int e = 0; e < 16; e++) counter[f][e] = 0;
        first_valid[f] = 0;
        last_valid[f] = 0;
        first_code[f] = 0;
        last_code[f] = 0;
        first_hdr[f] = 0;
        last_hdr[f] = 0;
        uncor_status[f] = 0;
        uncor_mask[f] = 32'h0040_0000;
        uncor_severity[f] = 32'h0046_2030;
        corr_status[f] = 0;
        corr_mask[f] = 32'h0000_6000;
        first_error[f] = 0;
        header_log[f] = 0;
        previous_valid[f] = 0;
        for (int w = 0; w < 3; w++) shadow_register[f][w] = SHADOW_NONE;
        function_reset(f);
      end
      cpl_timeout = 50000;
      quarantine = 100000;
      cpl_mode = 0;
    endfunction

    function void function_reset(int f);
      command[f] = 0;
      target_abort[f] = 0;
      system_error[f] = 0;
      parity_error[f] = 0;
      cache_line[f] = 0;
      int_line[f] = 0;
      for (int i = 0; i < 6; i++) bar_raw[f][i] = 0;
      power_state[f] = 0;
      msix_enable[f] = 0;
      msix_mask[f] = 0;
      dev_ctl[f] = 16'h2910;
      dev_status[f] = 0;
      link_ctl[f] = 0;
      dev_ctl2[f] = 0;
      power_limit[f] = 0;
      bus[f] = 0;
      device[f] = 0;
      bus_valid[f] = 0;
      window_ctrl[f] = 0;
      xlat2[f] = 0;
      xlat4[f] = 0;
      for (int w = 0; w < 3; w++) begin
        if (w == 2 || shadow_register[f][w] >= SHADOW_XLAT2) shadow_register[f][w] = SHADOW_NONE;
      end
    endfunction

    function bit usable(int f);
      return link_up[f] && command[f][2] && bus_valid[f] && power_state[f] == 2'b00 && !flush_busy[f];
    endfunction

    // BAR address bits of a 64-bit window of 2^size bytes
    function automatic bit [63:0] window_base(bit [63:0] raw, bit [5:0] size);
      bit [63:0] span = 64'd1 << size;
      return raw & ~(span - 1);
    endfunction

    function bit [31:0] bar_read(int f, int index);
      bit [63:0] base;
      case (index)
        0: return bar_raw[f][0] & 32'hffff_c000;
        1: begin
          if (size1[f] == 0) return 0;
          base = window_base({32'd0, bar_raw[f][1]}, size1[f]);
          return base[31:0] | 32'h8;
        end
        2, 3: begin
          if (size2[f] == 0) return 0;
          base = window_base({bar_raw[f][3], bar_raw[f][2]}, size2[f]);
          return (index == 2) ? (base[31:0] | 32'hc) : base[63:32];
        end
        default: begin
          if (size4[f] == 0) return 0;
          base = window_base({bar_raw[f][5], bar_raw[f][4]}, size4[f]);
          return (index == 4) ? (base[31:0] | 32'hc) : base[63:32];
        end
      endcase
    endfunction

    // Configuration space, byte offset of the DW
    function bit [31:0] cfg_read(int f, int offset);
      case (offset)
        'h000: return vid_did[f];
        'h004:
        return {
          parity_error[f], system_error[f], 2'd0, target_abort[f], 6'd0, 1'b1, 4'd0, command[f]
        };
        'h008: return class_rev[f];
        'h00c: return {24'd0, cache_line[f]};
        'h010, 'h014, 'h018, 'h01c, 'h020, 'h024: return bar_read(f, (offset - 'h10) / 4);
        'h02c: return subsys[f];
        'h034: return 32'h40;
        'h03c: return {24'd0, int_line[f]};
        'h040: return {16'h0003, 8'h50, 8'h01};
        'h044: return {28'd0, 1'b1, 1'b0, power_state[f]};
        'h050: return {msix_enable[f], msix_mask[f], 3'd0, 11'd31, 8'h60, 8'h11};
        'h054: return 32'h2000;
        'h058: return 32'h3000;
        'h060: return {16'h0002, 8'h00, 8'h10};
        'h064: return {4'd0, power_limit[f], 2'd0, 1'b1, 9'd0, 1'b1, 2'd0, 3'b010};
        'h068: return {12'd0, dev_status[f], dev_ctl[f]};
        'h06c: return {8'd0, 1'b0, 1'b1, 12'd0, 6'd8, 4'd5};
        'h070: return {6'd0, link_status[f], link_ctl[f]};
        'h084: return 32'h0003_0000;
        'h088: return {16'd0, dev_ctl2[f]};
        'h08c: return 32'h0000_003e;
        'h100: return 32'h0002_0001;
        'h104: return uncor_status[f];
        'h108: return uncor_mask[f];
        'h10c: return uncor_severity[f];
        'h110: return corr_status[f];
        'h114: return corr_mask[f];
        'h118: return {27'd0, first_error[f]};
        'h11c: return header_log[f][31:0];
        'h120: return header_log[f][63:32];
        'h124: return header_log[f][95:64];
        'h128: return header_log[f][127:96];
        default: return 0;
      endcase
    endfunction

    function void cfg_write(int f, int offset, bit [3:0] be, bit [31:0] data, bit [12:0] cfg_id);
      bit [31:0] bits = merge(0, data, be);
      if (!link_up[f]) return;
      bus[f] = cfg_id[12:5];
      device[f] = cfg_id[4:0];
      bus_valid[f] = 1;
      case (offset)
        'h004: begin
          command[f] = (command[f] & ~(merge(0, 32'hffff, be) & 16'h0546)) |
              (data[15:0] & merge(0, 32'hffff, be) & 16'h0546);
          if (bits[27]) target_abort[f] = 0;
          if (bits[30]) system_error[f] = 0;
          if (bits[31]) parity_error[f] = 0;
        end
        'h00c: if (be[0]) cache_line[f] = data[7:0];
        'h010, 'h014, 'h018, 'h01c, 'h020, 'h024:
        bar_raw[f][(offset-'h10)/4] = merge(bar_raw[f][(offset-'h10)/4], data, be);
        'h03c: if (be[0]) int_line[f] = data[7:0];
        'h044: if (be[0] && (data[1:0] == 2'b00 || data[1:0] == 2'b11)) power_state[f] = data[1:0];
        'h050: if (be[3]) {msix_enable[f], msix_mask[f]} = data[31:30];
        'h068: begin
          dev_ctl[f] = (dev_ctl[f] & ~(merge(0, 32'hffff, be) & 16'h79ff)) |
              (data[15:0] & merge(0, 32'hffff, be) & 16'h79ff);
          dev_status[f] = dev_status[f] & ~bits[19:16];
        end
        'h070:
        link_ctl[f] = (link_ctl[f] & ~(merge(0, 32'hffff, be) & 16'h00c8)) |
            (data[15:0] & merge(0, 32'hffff, be) & 16'h00c8);
        'h088:
        dev_ctl2[f] = (dev_ctl2[f] & ~(merge(0, 32'hffff, be) & 16'h1300)) |
            (data[15:0] & merge(0, 32'hffff, be) & 16'h1300);
        'h104: uncor_status[f] = uncor_status[f] & ~(bits & UNCOR_WRITABLE);
        'h108:
        uncor_mask[f] = (uncor_mask[f] & ~(merge(0, '1, be) & UNCOR_CONTROL)) |
            (bits & UNCOR_CONTROL);
        'h10c:
        uncor_severity[f] = (uncor_severity[f] & ~(merge(0, '1, be) & UNCOR_CONTROL)) |
            (bits & UNCOR_CONTROL);
        'h110: corr_status[f] = corr_status[f] & ~(bits & CORR_WRITABLE);
        'h114:
        corr_mask[f] = (corr_mask[f] & ~(merge(0, '1, be) & CORR_CONTROL)) | (bits & CORR_CONTROL);
        default: ;
      endcase
    endfunction

    // Doorbells, scratchpads, vector map and MSI-X sit behind the db bus
    function bit db_range(int dw);
      return (dw >= 'h100 && dw < 'h1c0) || dw >= 'h800;
    endfunction

    // BAR0 of function f, DW index
    function bit [31:0] bar0_read(int f, int dw);
      int other = 1 - f;
      if (db_range(dw)) return db_mem[f][dw];
      if (dw == 0) return {29'd0, link_up[other], usable(other), f[0]};
      if (dw == 1) return {29'd0, window_ctrl[f]};
      if (dw == 4) return xlat2[f][31:0];
      if (dw == 5) return xlat2[f][63:32];
      if (dw == 6) return xlat4[f][31:0];
      if (dw == 7) return xlat4[f][63:32];
      if (dw >= 'h40 && dw < 'ha0) return table_mem[f]['h100+dw-'h40][31:0] & 32'h8000_ffff;
      if (dw >= 'h200 && dw < 'h400) begin
        bit [63:0] entry = table_mem[f][(dw-'h200)/2] & 64'hffff_ffff_ffff_f001;
        return dw[0] ? entry[63:32] : entry[31:0];
      end
      return 0;
    endfunction

    // 64-bit register a DW belongs to, SHADOW_NONE for the others
    function int shadow_of(int dw);
      if (dw == 4 || dw == 5) return SHADOW_XLAT2;
      if (dw == 6 || dw == 7) return SHADOW_XLAT4;
      if (dw >= 'h200 && dw < 'h400) return (dw - 'h200) / 2;
      return SHADOW_NONE;
    endfunction

    function bit [63:0] register64(int f, int register);
      if (register == SHADOW_XLAT2) return xlat2[f];
      if (register == SHADOW_XLAT4) return xlat4[f];
      return table_mem[f][register];
    endfunction

    function void commit64(int f, int register, bit [63:0] value);
      if (register == SHADOW_XLAT2) xlat2[f] = value;
      else if (register == SHADOW_XLAT4) xlat4[f] = value;
      else table_mem[f][register] = value & 64'hffff_ffff_ffff_f001;
    endfunction

    // A HI write commits the writer's own LO bytes for this register, else keeps the live LO
    function void bar0_write(int f, int writer, int dw, bit [3:0] be, bit [31:0] data);
      int register = shadow_of(dw);
      if (!link_up[f]) return;
      if (db_range(dw)) db_mem[f][dw] = merge(db_mem[f][dw], data, be);
      if (dw == 1 && be[0]) window_ctrl[f] = data[2:0];
      if (dw >= 'h40 && dw < 'ha0) begin
        int entry = 'h100 + dw - 'h40;
        table_mem[f][entry] = {32'd0, merge(table_mem[f][entry][31:0], data, be) & 32'h8000_ffff};
      end
      if (register == SHADOW_NONE) return;
      if (!dw[0]) begin
        if (shadow_register[f][writer] == register) begin
          shadow_data[f][writer] = merge(shadow_data[f][writer], data, be);
          shadow_be[f][writer] |= be;
        end else begin
          shadow_register[f][writer] = register;
          shadow_data[f][writer] = data;
          shadow_be[f][writer] = be;
        end
      end else begin
        bit [63:0] value = register64(f, register);
        value[63:32] = merge(value[63:32], data, be);
        if (shadow_register[f][writer] == register) begin
          value[31:0] = merge(value[31:0], shadow_data[f][writer], shadow_be[f][writer]);
          shadow_register[f][writer] = SHADOW_NONE;
        end
        commit64(f, register, value);
      end
    endfunction

    // An aligned QW write commits both halves at once and frees the writer's shadow
    function void bar0_write_qw(int f, int writer, int dw, bit [7:0] be, bit [63:0] data);
      int register = shadow_of(dw);
      bit [63:0] value;
      if (register == SHADOW_NONE) begin
        bar0_write(f, writer, dw, be[3:0], data[31:0]);
        bar0_write(f, writer, dw + 1, be[7:4], data[63:32]);
        return;
      end
      if (!link_up[f]) return;
      value = register64(f, register);
      value = {merge(value[63:32], data[63:32], be[7:4]), merge(value[31:0], data[31:0], be[3:0])};
      commit64(f, register, value);
      shadow_register[f][writer] = SHADOW_NONE;
    endfunction

    // APB map, byte address
    function bit [31:0] apb_read(bit [15:0] address, output bit error);
      int side;
      error = 0;
      if (address >= 16'h4000 && address < 16'hc000) begin
        return bar0_read(address >= 16'h8000, (address & 16'h3fff) / 4);
      end
      if (address == 0) return 32'h4d4b_4201;
      for (side = 0; side < 2; side++) begin
        case (int'(address) - 'h40 * side)
          'h10: return vid_did[side];
          'h14: return subsys[side];
          'h18: return class_rev[side];
          'h1c: return size1[side];
          'h20: return size2[side];
          'h24: return size4[side];
          'h28: return link_status[side];
          default: ;
        endcase
      end
      if (address == 'h100) return cpl_timeout;
      if (address == 'h104) return quarantine;
      if (address == 'h108) return cpl_mode;
      for (int direction = 0; direction < 2; direction++) begin
        int offset = int'(address) - 'h180 - 'h10 * direction;
        if (offset >= 0 && offset < 'hc && offset % 4 == 0) return occupancy[direction][offset/4];
      end
      for (side = 0; side < 2; side++) begin
        int offset = int'(address) - 'h200 - 'h100 * side;
        if (offset == 0) return {first_valid[side], 27'd0, first_code[side]};
        if (offset >= 4 && offset <= 'h10) return first_hdr[side][32*(offset/4-1)+:32];
        if (offset == 'h14) return {last_valid[side], 27'd0, last_code[side]};
        if (offset >= 'h18 && offset <= 'h24) return last_hdr[side][32*((offset-'h18)/4)+:32];
        if (offset >= 'h80 && offset < 'hc0) return counter[side][(offset-'h80)/4];
      end
      error = 1;
      return 0;
    endfunction

    function automatic bit [5:0] clamp(bit [7:0] value, int low, int high);
      if (value == 0) return 0;
      if (value < low) return low;
      if (value > high) return high;
      return value;
    endfunction

    // Counter clears and log clears are applied by the cycle monitor
    function void apb_write(int port, bit [15:0] address, bit [3:0] strb, bit [31:0] data);
      bit [31:0] merged;
      if (address >= 16'h4000 && address < 16'hc000) begin
        bar0_write(address >= 16'h8000, port, (address & 16'h3fff) / 4, strb, data);
        return;
      end
      for (int side = 0; side < 2; side++) begin
        case (int'(address) - 'h40 * side)
          'h10: vid_did[side] = merge(vid_did[side], data, strb);
          'h14: subsys[side] = merge(subsys[side], data, strb);
          'h18: class_rev[side] = merge(class_rev[side], data, strb);
          'h1c: if (strb[0]) size1[side] = clamp(data[7:0], 20, 31);
          'h20: if (strb[0]) size2[side] = clamp(data[7:0], 12, 63);
          'h24: if (strb[0]) size4[side] = clamp(data[7:0], 12, 63);
          'h28: link_status[side] = merge({22'd0, link_status[side]}, data, strb) & 32'h3ff;
          default: ;
        endcase
      end
      if (address == 'h100) begin
        merged = merge(cpl_timeout, data, strb);
        cpl_timeout = (merged < 10) ? 10 : (merged > 64000) ? 64000 : merged;
      end
      if (address == 'h104) quarantine = merge(quarantine, data, strb);
      if (address == 'h108 && strb[0]) cpl_mode = data[1:0];
    endfunction

    // One cycle of events and logs on side f
    function void event_cycle(int f, bit [`MKB_EVT_SRC*16-1:0] events, bit old_write,
                              bit [`MKB_LOG_SRC-1:0] log_valid, bit [`MKB_LOG_SRC*4-1:0] log_code,
                              bit [`MKB_LOG_SRC*128-1:0] log_hdr, bit clear_counter,
                              int clear_index, bit clear_log);
      bit [31:0] uncor_set = 0;
      bit [31:0] plain = 0;
      bit [31:0] advisory = 0;
      bit corr = 0;
      int winner = -1;
      int highest = -1;
      bit winner_old;
      bit highest_old;
      bit [31:0] new_bits;
      bit [`MKB_EVT_SRC*16-1:0] reported;

      // Events that reach the function, AER and messages
      reported = events;
      if (old_write) begin
        for (int e = 0; e < 16; e++) begin
          if (old_write_event(e)) reported[16*POSTED_SOURCE+e] = 0;
        end
      end

      for (int e = 0; e < 16; e++) begin
        int unsigned count = 0;
        int unsigned seen = 0;
        longint unsigned sum;
        for (int s = 0; s < `MKB_EVT_SRC; s++) count += events[16*s+e];
        for (int s = 0; s < `MKB_EVT_SRC; s++) seen += reported[16*s+e];
        if (clear_counter && clear_index == e) counter[f][e] = 0;
        sum = longint'(counter[f][e]) + count;
        counter[f][e] = (sum > 32'hffff_ffff) ? 32'hffff_ffff : sum[31:0];
        count = seen;
        if (count != 0 && aer_uncor_bit(e) != 0 && e != 4 && e != 5) plain[aer_uncor_bit(e)] = 1;
        if (count != 0 && e == 8) corr = 1;
        if (count != 0 && (e == 5 || e == 7)) target_abort[f] = link_up[f];
        if (count != 0 && e == 14) parity_error[f] = link_up[f];
        if (count != 0 && e == 4) dev_status[f][3] = link_up[f];
      end

      // UR and CA from translation are those of non-posted requests, advisory unless fatal
      for (int s = 0; s < `MKB_EVT_SRC; s++) begin
        for (int k = 0; k < 2; k++) begin
          int position = (k == 0) ? 20 : 15;
          if (reported[16*s+4+k]) begin
            if (s == REQUEST_SOURCE && !uncor_severity[f][position]) advisory[position] = 1;
            else plain[position] = 1;
          end
        end
      end
      uncor_set = plain | (corr_mask[f][13] ? 32'd0 : advisory);

      if (corr || advisory != 0) dev_status[f][0] = link_up[f];
      if (plain & ~uncor_severity[f]) dev_status[f][1] = link_up[f];
      if (plain & uncor_severity[f]) dev_status[f][2] = link_up[f];

      // Lowest source goes to the first log, highest to the last
      for (int s = `MKB_LOG_SRC - 1; s >= 0; s--) if (log_valid[s]) winner = s;
      for (int s = 0; s < `MKB_LOG_SRC; s++) if (log_valid[s]) highest = s;
      winner_old = winner == POSTED_LOG_SOURCE && old_write &&
          old_write_event(log_code[4*winner+:4]);
      highest_old = highest == POSTED_LOG_SOURCE && old_write &&
          old_write_event(log_code[4*highest+:4]);
      if (clear_log) begin
        first_valid[f] = 0;
        first_code[f]  = 0;
        first_hdr[f]   = 0;
        last_valid[f]  = 0;
        last_code[f]   = 0;
        last_hdr[f]    = 0;
      end
      if (winner >= 0) begin
        if (!first_valid[f]) begin
          first_valid[f] = 1;
          first_code[f]  = log_code[4*winner+:4];
          first_hdr[f]   = log_hdr[128*winner+:128];
        end
        last_valid[f] = 1;
        last_code[f]  = log_code[4*highest+:4];
        last_hdr[f]   = log_hdr[128*highest+:128];
      end

      // First Error Pointer takes the lowest unmasked bit that becomes set while it is free
      new_bits = uncor_set & ~uncor_status[f] & ~uncor_mask[f];
      if (!uncor_status[f][first_error[f]] && new_bits != 0) begin
        int position = 0;
        bit found = 0;
        while (!new_bits[position]) position++;
        first_error[f] = position;

        // Header from a log of this bit in this cycle, else in the previous one, never from an
        // old write's log
        if (winner >= 0 && !winner_old && aer_uncor_bit(log_code[4*winner+:4]) == position) begin
          header_log[f] = log_hdr[128*winner+:128];
          found = 1;
        end
        if (!found && winner >= 0 && !highest_old &&
            aer_uncor_bit(log_code[4*highest+:4]) == position) begin
          header_log[f] = log_hdr[128*highest+:128];
          found = 1;
        end
        for (int k = 0; k < 2; k++) begin
          if (!found && previous_valid[f] && !previous_old[f][k] &&
              aer_uncor_bit(previous_code[f][k]) == position) begin
            header_log[f] = previous_hdr[f][k];
            found = 1;
          end
        end
      end
      previous_valid[f] = (winner >= 0);
      if (winner >= 0) begin
        previous_old[f][0]  = winner_old;
        previous_old[f][1]  = highest_old;
        previous_code[f][0] = log_code[4*winner+:4];
        previous_hdr[f][0]  = log_hdr[128*winner+:128];
        previous_code[f][1] = log_code[4*highest+:4];
        previous_hdr[f][1]  = log_hdr[128*highest+:128];
      end
      uncor_status[f] |= uncor_set;
      if (corr) corr_status[f][14] = 1;
      if (advisory != 0) corr_status[f][13] = 1;
    endfunction

    // ERR_FATAL or ERR_NONFATAL taken from the error unit of side f while SERR# Enable is set
    function void message_sent(int f, bit [7:0] code, bit serr_enable, bit side_up);
      if (code != `MKB_MSG_ERR_COR && serr_enable && side_up) system_error[f] = 1;
    endfunction

  endclass

endpackage
