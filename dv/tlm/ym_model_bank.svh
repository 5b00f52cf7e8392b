// Model settings banks and frames

  // Settings bank
  class ym_bank;
    bit [31:0] regs[NumBankRegs];
    bit [31:0] wtable[256];
    bit [31:0] jtable[JetCalWords];

    function void reset_regs();
      for (int index = 0; index < NumBankRegs; index++) regs[index] = BankReset[index];
    endfunction

    function void copy_from(ym_bank other);
      regs   = other.regs;
      wtable = other.wtable;
      jtable = other.jtable;
    endfunction

    function int pt_min(int collection);
      return int'(regs[collection][13:0]);
    endfunction
    function int qual_min(int collection);
      return int'(regs[collection][18:16]);
    endfunction
    function int eta_max(int collection);
      return int'(regs[collection][30:20]);
    endfunction
    function int z0_min();
      return sext(longint'(regs[3][9:0]), 10);
    endfunction
    function int z0_max();
      return sext(longint'(regs[3][25:16]), 10);
    endfunction
    function int link_dr2();
      return int'(regs[4][16:0]);
    endfunction
    function int energy_margin();
      return int'(regs[5][13:0]);
    endfunction
    function int muon_dr2();
      return int'(regs[6][16:0]);
    endfunction
    function int pv_dz();
      return int'(regs[7][9:0]);
    endfunction
    function int cone_dr2();
      return int'(regs[8][16:0]);
    endfunction
    function int min_dr2();
      int value = int'(regs[9][16:0]);
      return value == 0 ? 1 : value;
    endfunction
    function int zone_bound(int zone);
      case (zone)
        0: return int'(regs[10][10:0]);
        1: return int'(regs[10][26:16]);
        default: return int'(regs[11][10:0]);
      endcase
    endfunction
    function int log_offset();
      return int'(regs[12][9:0]);
    endfunction
    function int jet_seed_pt();
      return int'(regs[13][13:0]);
    endfunction
    function int jet_cone_dr2();
      return int'(regs[14][17:0]);
    endfunction
    function int ht_jet_pt();
      return int'(regs[15][20:0]);
    endfunction
    function int ht_jet_eta();
      return int'(regs[17][10:0]);
    endfunction
    function ym_iso_settings_t iso();
      ym_iso_settings_t settings;
      settings.e_pt      = int'(regs[BankIsoFirst][13:0]);
      settings.g_pt      = int'(regs[BankIsoFirst+1][13:0]);
      settings.tau_pt    = int'(regs[BankIsoFirst+2][13:0]);
      settings.eg_cone   = int'(regs[BankIsoFirst+3][17:0]);
      settings.eg_inner  = int'(regs[BankIsoFirst+4][17:0]);
      settings.tau_cone  = int'(regs[BankIsoFirst+5][17:0]);
      settings.tau_inner = int'(regs[BankIsoFirst+6][17:0]);
      return settings;
    endfunction
    function ym_tau_settings_t tau();
      ym_tau_settings_t settings;
      settings.signal_dr2 = int'(regs[BankTauFirst][17:0]);
      settings.pi0_pt     = int'(regs[BankTauFirst+1][13:0]);
      settings.iso_rel    = int'(regs[BankTauFirst+2][7:0]);
      return settings;
    endfunction
    function bit jet_cal_enable();
      return regs[BankJetCal][0];
    endfunction
    function int jet_cal_shift();
      return int'(regs[BankJetCal][JetCalShiftLsb+:JetCalShiftW]);
    endfunction
  endclass

  // Range of a banked register's value, where it has one
  function automatic bit bank_value_ok(int bank_reg, bit [31:0] value);
    case (bank_reg)
      13: return value[13:0] != 0;
      14: return value[17:0] != 0 && value[17:0] <= JetConeMax;
      18, 19, 20: return value[13:0] != 0;
      21, 23, 25: return value[17:0] != 0 && value[17:0] <= JetConeMax;
      26: return value[13:0] != 0;
      22, 24: return value[17:0] <= JetConeMax;
      default: return 1;
    endcase
  endfunction

  // One received frame
  class ym_frame;
    ym_role_e           role;
    longint             slot;
    bit          [15:0] event_num;
    int                 count;
    bit                 overcap;
    bit          [63:0] objects        [$];
    int                 received_early;
    int                 seen;
    ym_outcome_e        outcome;
    longint             end_cycle;
    bit          [31:0] crc_state;
  endclass
