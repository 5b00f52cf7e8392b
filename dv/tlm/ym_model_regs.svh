// Model registers

    // Take a read's value in its setup phase
    function void take_read(ym_sample_t in);
      ym_apb_expect_t response;
      setup_cycle = cycle;
      if (in.pwrite) return;
      response = apb(in, 0);
      setup_rdata = response.rdata;
      setup_state = model_state({in.paddr[11:2], 2'b00});
    endfunction

    // Register values that the tests compare themselves, as they stood in the setup phase
    function bit [31:0] model_state(bit [11:0] address);
      case (address)
        AddrStatus: return status_word();
        AddrSlotCount: return 32'(16'(slot));
        AddrSyncErrors: return 32'(sync_errors);
        AddrCascadeDiscards: return 32'(cascade_discards);
        AddrWatchdogCount: return 32'(watchdog_count);
        default: return 0;
      endcase
    endfunction

    // STATUS.locked reads set two cycles and STATUS.active_bank changes three cycles after the
    // start of the read-out that locks or takes the switch
    function bit [31:0] status_word();
      bit locked_bit = locked && cycle >= lock_cycle + 2;
      bit bank_bit = cycle < switch_readout + 3 ? !active_bank : active_bank;
      return {27'b0, switch_pending, bank_bit, busy_status, locked_bit, running};
    endfunction

    function bit [31:0] merge_bytes(bit [31:0] old_value, bit [31:0] data, bit [3:0] strobe);
      bit [31:0] value = old_value;
      for (int lane = 0; lane < 4; lane++) if (strobe[lane]) value[8*lane+:8] = data[8*lane+:8];
      return value;
    endfunction

    function ym_apb_expect_t apb(ym_sample_t in, bit apply = 1);
      ym_apb_expect_t response = '{default: 0};
      bit [11:0] address = {in.paddr[11:2], 2'b00};
      bit static_open = !enable && !busy_status;
      bit pending = switch_pending || setup_pending;
      bit [31:0] value;
      int bank_reg;
      response.access = 1;
      response.check_err = 1;
      response.check_rdata = !in.pwrite;
      if (apply) setup_pending = 0;

      if (address >= AddrWtable && address < 12'hC00) begin
        int index = int'((address - AddrWtable) >> 2);
        if (pending) begin
          response.err   = 1;
          response.rdata = 0;
          if (apply) cover_now[CovDr11BankWritePending] = 1;
        end else if (in.pwrite) begin
          if (apply)
            bank[!active_bank].wtable[index] = merge_bytes(
                bank[!active_bank].wtable[index], in.pwdata, in.pstrb
            );
        end else begin
          response.rdata = bank[!active_bank].wtable[index];
        end
        return response;
      end

      // Calibration table: the factor of the even pT bin in [11:0], the odd one in [27:16]
      if (address >= AddrJetCal) begin
        int index = int'((address - AddrJetCal) >> 2);
        if (pending) begin
          response.err   = 1;
          response.rdata = 0;
          if (apply) cover_now[CovDr11BankWritePending] = 1;
        end else if (in.pwrite) begin
          if (apply)
            bank[!active_bank].jtable[index] = merge_bytes(
                bank[!active_bank].jtable[index], in.pwdata, in.pstrb
            ) & JetCalWordMask;
        end else begin
          response.rdata = bank[!active_bank].jtable[index];
        end
        return response;
      end

      if (address >= AddrBankFirst && address < AddrBankFirst + 4 * NumBankRegs &&
          address != AddrCommit) begin
        bank_reg = int'((address - AddrBankFirst) >> 2);
        value = merge_bytes(bank[!active_bank].regs[bank_reg], in.pwdata, in.pstrb) &
            BankMask[bank_reg];
        if (in.pwrite) begin
          if (pending) begin
            response.err = 1;
            cover_now[CovDr11BankWritePending] = 1;
          end else if (!bank_value_ok(bank_reg, value)) begin
            response.err = 1;
          end else if (apply) begin
            bank[!active_bank].regs[bank_reg] = value;
          end
        end else begin
          response.rdata = bank[!active_bank].regs[bank_reg];
        end
        return response;
      end

      if (address == AddrStatus) begin
        response.err   = in.pwrite;
        response.rdata = status_word();
        return response;
      end

      // Read-only counters: a write is refused, a read is not predicted
      if ((address >= 12'h400 && address < 12'h580) ||
          (address >= AddrSlotCount && address <= AddrTopnDrops)) begin
        response.check_rdata = 0;
        response.err = in.pwrite;
        return response;
      end

      // Sticky interrupt bits are checked later, when every set is known
      if (address == AddrIrqStatus) begin
        response.check_rdata = 0;
        value = merge_bytes(32'(0), in.pwdata, in.pstrb);
        if (in.pwrite && apply && value[NumIrq-1:0] != 0)
          irq_writes.push_back('{clear: value[NumIrq-1:0], mask_write: 0, mask: '0, cycle: cycle
                               });
        return response;
      end

      if (in.pwrite && (address == AddrLatency || address == AddrLinkEnable ||
                        address == AddrLinkId || address == AddrChainPos ||
                        address == AddrRelock || address == AddrTimeout ||
                        address == AddrSatPolicy || address == AddrCascadeWindow ||
                        address == AddrDefaultZ0) && !enable && busy_status)
        cover_now[CovR23StaticWriteBusy] = 1;

      case (address)
        AddrId: begin
          response.rdata = IdValue;
          response.err   = in.pwrite;
        end
        AddrCtrl: begin
          if (in.pwrite && apply) begin
            value = merge_bytes(32'(enable), in.pwdata, in.pstrb);
            if (enable && !value[0] && running && phase != 0) cover_now[CovDr10DisableMidSlot] = 1;
            enable = value[0];
          end
          response.rdata = 32'(enable);
        end
        AddrIrqMask: begin
          if (in.pwrite && apply) begin
            irq_mask = 8'(merge_bytes(32'(irq_mask), in.pwdata, in.pstrb));
            irq_writes.push_back('{clear: '0, mask_write: 1, mask: irq_mask, cycle: cycle});
          end
          response.rdata = 32'(irq_mask);
        end
        AddrCounterClear: begin
          // Keep the increments of this cycle, which were applied before the write
          value = merge_bytes(32'(0), in.pwdata, in.pstrb);
          if (in.pwrite && apply && value[0]) begin
            sync_errors = sync_errors - base_sync;
            cascade_discards = cascade_discards - base_discards;
            watchdog_count = watchdog_count - base_watchdog;
            for (int link = 0; link < NumLinks; link++) begin
              stale_drops[link] = stale_drops[link] - base_stale[link];
              stale_open[link]  = stale_open[link] - base_stale_open[link];
            end
          end
        end
        AddrCommit: begin
          if (in.pwrite) begin
            if (pending) begin
              response.err = 1;
              cover_now[CovDr11BankWritePending] = 1;
            end else if (apply) begin
              value = merge_bytes(32'(commit_event), in.pwdata, in.pstrb);
              commit_event = value[15:0];
              commit_cycle = cycle;
              commit_while_busy = busy_status;
              switch_pending = 1;
              switch_taken = 0;
            end
          end
        end
        AddrLatency: begin
          value = merge_bytes(32'(latency), in.pwdata, in.pstrb) & 32'h1FF;
          if (in.pwrite) begin
            if (!static_open || value < LatencyMin || value > LatencyMax) response.err = 1;
            else if (apply) latency = 9'(value);
          end
          response.rdata = 32'(latency);
        end
        AddrLinkEnable: begin
          value = merge_bytes(32'(link_enable), in.pwdata, in.pstrb);
          if (in.pwrite) begin
            if (!static_open) response.err = 1;
            else if (apply) link_enable = 6'(value);
          end
          response.rdata = 32'(link_enable);
        end
        AddrLinkId: begin
          value = merge_bytes(32'(link_id), in.pwdata, in.pstrb);
          if (in.pwrite) begin
            if (!static_open) response.err = 1;
            else if (apply) link_id = 18'(value);
          end
          response.rdata = 32'(link_id);
        end
        AddrChainPos: begin
          value = merge_bytes(32'(chain_pos), in.pwdata, in.pstrb);
          if (in.pwrite) begin
            if (!static_open) response.err = 1;
            else if (apply) chain_pos = 3'(value);
          end
          response.rdata = 32'(chain_pos);
        end
        AddrRelock: begin
          value = merge_bytes(32'(relock), in.pwdata, in.pstrb) & 32'hFF;
          if (in.pwrite) begin
            if (!static_open || value == 0) response.err = 1;
            else if (apply) relock = 8'(value);
          end
          response.rdata = 32'(relock);
        end
        AddrTimeout: begin
          value = merge_bytes(32'(timeout), in.pwdata, in.pstrb) & 32'hFF;
          if (in.pwrite) begin
            if (!static_open || value == 0) response.err = 1;
            else if (apply) timeout = 8'(value);
          end
          response.rdata = 32'(timeout);
        end
        AddrSatPolicy: begin
          value = merge_bytes(32'(sat_policy), in.pwdata, in.pstrb);
          if (in.pwrite) begin
            if (!static_open) response.err = 1;
            else if (apply) sat_policy = 6'(value);
          end
          response.rdata = 32'(sat_policy);
        end
        AddrCascadeWindow: begin
          value = merge_bytes(32'(cascade_window), in.pwdata, in.pstrb) & 32'h3F;
          if (in.pwrite) begin
            if (!static_open || value > CascadeWindowMax) response.err = 1;
            else if (apply) cascade_window = 6'(value);
          end
          response.rdata = 32'(cascade_window);
        end
        AddrDefaultZ0: begin
          value = merge_bytes(32'(default_z0), in.pwdata, in.pstrb);
          if (in.pwrite) begin
            if (!static_open) response.err = 1;
            else if (apply) default_z0 = 10'(value);
          end
          response.rdata = 32'(default_z0);
        end
        default: begin
          response.err   = in.pwrite;
          response.rdata = 0;
        end
      endcase
      return response;
    endfunction
