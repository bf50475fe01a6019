// ACE protocol and coherence checker over the ports of 1 to 4 caches, instantiated by dz_tb_ace_ic.
module dz_tb_ace_checker #(
  parameter dz_pkg::dz_cfg_t Cfg        = dz_pkg::DzL1Default,
  parameter int unsigned     NumMasters = 2,
  parameter type             ace_req_t  = logic,
  parameter type             ace_rsp_t  = logic
) (
  input logic                      clk_i,
  input logic                      rst_ni,
  input ace_req_t [NumMasters-1:0] ace_req_i,
  input ace_rsp_t [NumMasters-1:0] ace_rsp_i
);

  localparam int unsigned LineBytes = Cfg.line_bytes;
  localparam int unsigned BusBytes  = Cfg.ace_data_bits / 8;
  localparam int unsigned Beats     = LineBytes / BusBytes;
  localparam int unsigned BusSize   = $clog2(BusBytes);
  localparam int unsigned AddrBits  = Cfg.pa_bits;
  localparam int unsigned IdBits    = Cfg.ace_id_bits;

  // RACK bound of the L1 (RACK and WACK in the specification), counted from the last R
  // handshake of each read. The L2 states none.
  localparam int unsigned RackBeatsTerm = (Beats >= 4) ? 4 : 8;
  localparam int unsigned RackBound     = 6 * RackBeatsTerm + 13;

  typedef logic [AddrBits-1:0] addr_t;
  typedef logic [IdBits-1:0] id_t;

  // Line state as seen from the port; a Unique line may have turned dirty unseen, and a line
  // that answered a read snoop from T_U with data but no PassDirty is Shared, clean or dirty (T_SM).
  // T_PU and T_PS are poisoned dirty lines held Unique or Shared, known from a fill taken with
  // PassDirty and an error or from a snoop answer that kept a dirty line with Error set.
  // T_X is a dirty line that is either SharedDirty or poisoned with its Unique attribute, after
  // an answer with Error that fits both (a dirty word that was read uncorrectable is poisoned
  // only when its repair runs).
  typedef enum logic [3:0] {
    T_I,
    T_S,
    T_SD,
    T_SM,
    T_U,
    T_UD,
    T_PU,
    T_PS,
    T_X
  } track_e;

  typedef enum int {
    C_NONE,
    C_READ_DATA,
    C_READ_UNIQUE,
    C_READ_SHARED,
    C_CLEAN_UNIQUE,
    C_MAKE_UNIQUE,
    C_CLEAN_SHARED,
    C_CLEAN_INVALID,
    C_MAKE_INVALID,
    C_WRITE_BACK,
    C_WRITE_CLEAN,
    C_EVICT
  } coh_e;

  class read_rec;
    id_t         id;
    addr_t       line;
    coh_e        kind;
    int unsigned len;
    int unsigned beats;
    bit          first_beat;
    longint      last_cycle;
    bit          late;
  endclass

  class write_rec;
    id_t         id;
    addr_t       line;
    coh_e        kind;
    int unsigned len;
    bit          needs_data;
    bit          data_in;
    longint      data_cycle;
    longint      stall_mark;
  endclass

  class snoop_rec;
    addr_t       line;
    logic [3:0]  snoop;
    track_e      snapshot;
    bit          written_back;
    bit          evicted;
    longint      ac_cycle;
  endclass

  // Set to 0 by a test that lengthens B or RACK beyond its bound on purpose
  bit          b_bound_check = 1'b1;
  bit          rack_bound_check = Cfg.variant == dz_pkg::DZ_VARIANT_L1;
  int unsigned b_bound = 20;
  // A WriteBack, WriteClean or Evict raises AWVALID only after the CR handshakes of the snoops
  // of its line whose AC came before, except for snoops held once snoops of the line have kept
  // the write back for SnoopHoldCycles. The port does not show when the write was ready, so
  // the hold is counted from the first AC of a run of snoops of the line, which is generous.
  bit          snoop_write_check = 1'b1;
  localparam int unsigned SnoopHoldCycles = 16;
  localparam int unsigned SnoopRunGap     = 32;   // quiet cycles that end a run of snoops
  int unsigned error_count = 0;
  longint      cycle = 0;

  read_rec     reads[NumMasters][$];
  read_rec     rack_due[NumMasters][$];
  write_rec    writes[NumMasters][$];
  write_rec    wack_due[NumMasters][$];
  int unsigned w_count[NumMasters];
  int unsigned w_bursts[NumMasters][$];
  snoop_rec    snoops[NumMasters][$];
  int unsigned cd_count[NumMasters];
  longint      cd_bursts[NumMasters];
  longint      dt_responses[NumMasters];
  longint      b_stalls[NumMasters] = '{default: 0};
  bit          line_open[NumMasters][addr_t];
  bit          aw_waiting[NumMasters];            // AWVALID high without a handshake
  longint      snoop_run_start[NumMasters][addr_t];
  longint      snoop_seen[NumMasters][addr_t];    // last AC or CR of the line
  track_e      track[NumMasters][addr_t];

  function automatic void fail(int unsigned master, string text);
    error_count++;
    $error("[ace_checker] cycle %0d master %0d: %s", cycle, master, text);
  endfunction

  function automatic addr_t line_of(addr_t addr);
    return addr & ~addr_t'(LineBytes - 1);
  endfunction

  function automatic track_e state_of(int unsigned master, addr_t line);
    return track[master].exists(line) ? track[master][line] : T_I;
  endfunction

  function automatic void set_state(int unsigned master, addr_t line, track_e state);
    if (state == T_I) track[master].delete(line);
    else track[master][line] = state;
  endfunction

  function automatic bit dirty(track_e state);
    return state inside {T_SD, T_UD, T_PU, T_PS, T_X};
  endfunction

  function automatic bit unique_state(track_e state);
    return state inside {T_U, T_UD, T_PU};
  endfunction

  function automatic bit poisoned(track_e state);
    return state == T_PU || state == T_PS;
  endfunction

  // Whether cr is also the answer of a dirty line that is not poisoned, with Error added
  function automatic bit dirty_row_with_error(logic [3:0] snoop, bit held_unique, logic [4:0] cr);
    logic [4:0] row;
    case (snoop)
      dz_pkg::AcSnoopReadOnce, dz_pkg::AcSnoopReadClean, dz_pkg::AcSnoopReadNotSharedDirty,
      dz_pkg::AcSnoopReadShared: row = 5'b01001;
      dz_pkg::AcSnoopReadUnique, dz_pkg::AcSnoopCleanInvalid: row = 5'b00101;
      dz_pkg::AcSnoopCleanShared: row = 5'b01101;
      default: row = 5'b00000;
    endcase
    if (held_unique) row[dz_pkg::CrWasUnique] = 1'b1;
    return row[dz_pkg::CrDataTransfer] && cr == (row | (5'b1 << dz_pkg::CrError));
  endfunction

  // Whether cr is an answer of the poisoned column, and whether the line then stays poisoned.
  // An L2 whose L1 keeps a Shared copy answers a ReadShared as a ReadClean and keeps the line.
  function automatic bit poisoned_fits(logic [3:0] snoop, bit held_unique, logic [4:0] cr,
                                       output bit keeps);
    logic [4:0] expected;
    poisoned_entry(snoop, held_unique, expected, keeps);
    if (cr == expected) return 1'b1;
    if (Cfg.variant == dz_pkg::DZ_VARIANT_L2 && snoop == dz_pkg::AcSnoopReadShared) begin
      poisoned_entry(dz_pkg::AcSnoopReadClean, held_unique, expected, keeps);
      return cr == expected;
    end
    return 1'b0;
  endfunction

  // Poisoned column of the snoop table: CR bits and whether the line stays, poisoned. A line
  // poisoned while Shared answers with WasUnique clear and keeps its Shared attribute.
  function automatic void poisoned_entry(logic [3:0] snoop, bit held_unique, output logic [4:0] cr,
                                         output bit keeps);
    logic [4:0] w;
    w = held_unique ? (5'b1 << dz_pkg::CrWasUnique) : 5'b0;
    keeps = 1'b1;
    case (snoop)
      dz_pkg::AcSnoopReadOnce, dz_pkg::AcSnoopReadClean, dz_pkg::AcSnoopReadNotSharedDirty,
      dz_pkg::AcSnoopCleanShared: begin
        cr = w | (5'b1 << dz_pkg::CrIsShared) | (5'b1 << dz_pkg::CrError) |
             (5'b1 << dz_pkg::CrDataTransfer);
      end
      dz_pkg::AcSnoopReadShared, dz_pkg::AcSnoopReadUnique, dz_pkg::AcSnoopCleanInvalid: begin
        cr = w | (5'b1 << dz_pkg::CrPassDirty) | (5'b1 << dz_pkg::CrError) |
             (5'b1 << dz_pkg::CrDataTransfer);
        keeps = 1'b0;
      end
      dz_pkg::AcSnoopMakeInvalid: begin
        cr = w | (5'b1 << dz_pkg::CrError);
        keeps = 1'b0;
      end
      default: begin
        cr = w;
        keeps = 1'b0;
      end
    endcase
  endfunction

  function automatic coh_e read_kind(logic [3:0] snoop, logic [1:0] domain);
    bit shareable;
    shareable = (domain == dz_pkg::AxDomainInner) || (domain == dz_pkg::AxDomainOuter);
    case (snoop)
      dz_pkg::ArSnoopCleanShared:  return C_CLEAN_SHARED;
      dz_pkg::ArSnoopCleanInvalid: return C_CLEAN_INVALID;
      dz_pkg::ArSnoopMakeInvalid:  return C_MAKE_INVALID;
      default: ;
    endcase
    if (!shareable) return C_NONE;
    case (snoop)
      dz_pkg::ArSnoopReadShared:                                return C_READ_SHARED;
      dz_pkg::ArSnoopReadUnique:                                return C_READ_UNIQUE;
      dz_pkg::ArSnoopCleanUnique:                               return C_CLEAN_UNIQUE;
      dz_pkg::ArSnoopMakeUnique:                                return C_MAKE_UNIQUE;
      dz_pkg::ArSnoopReadOnce, dz_pkg::ArSnoopReadClean,
      dz_pkg::ArSnoopReadNotSharedDirty:                        return C_READ_DATA;
      default:                                                  return C_NONE;
    endcase
  endfunction

  function automatic coh_e write_kind(logic [2:0] snoop, logic [1:0] domain);
    if (domain == dz_pkg::AxDomainSystem) return C_NONE;
    case (snoop)
      dz_pkg::AwSnoopWriteBack:  return C_WRITE_BACK;
      dz_pkg::AwSnoopWriteClean: return C_WRITE_CLEAN;
      dz_pkg::AwSnoopEvict:      return C_EVICT;
      default:                   return C_NONE;
    endcase
  endfunction

  function automatic bit carries_line(coh_e kind);
    return kind inside {C_READ_DATA, C_READ_UNIQUE, C_READ_SHARED, C_WRITE_BACK, C_WRITE_CLEAN};
  endfunction

  // Whole-line INCR for every coherent transaction, dataless ones included
  function automatic void check_shape(int unsigned master, string channel, coh_e kind, addr_t addr,
                                      int unsigned len, int unsigned size, logic [1:0] burst,
                                      logic [1:0] bar);
    if (addr != line_of(addr)) fail(master, $sformatf("%s coherent address 0x%0h not line aligned",
                                                       channel, addr));
    if (bar != 2'b00) fail(master, $sformatf("%s barrier bits %b", channel, bar));
    if (len != Beats - 1 || size != BusSize || burst != dz_pkg::AxBurstIncr) begin
      fail(master, $sformatf("%s coherent burst len %0d size %0d burst %b (%s) is not a full line",
                             channel, len, size, burst, carries_line(kind) ? "data" : "dataless"));
    end
  endfunction

  // Unique and dirty ownership after master took state on line
  function automatic void check_owners(int unsigned master, addr_t line);
    track_e mine;
    mine = state_of(master, line);
    for (int unsigned n = 0; n < NumMasters; n++) begin
      track_e other;
      if (n == master) continue;
      other = state_of(n, line);
      if (unique_state(mine) && other != T_I) begin
        fail(master, $sformatf("line 0x%0h Unique here while master %0d holds it", line, n));
      end
      if (mine != T_I && unique_state(other)) begin
        fail(master, $sformatf("line 0x%0h held here while master %0d holds it Unique", line, n));
      end
      if (dirty(mine) && dirty(other)) begin
        fail(master, $sformatf("line 0x%0h dirty here and in master %0d", line, n));
      end
    end
  endfunction

  // New state of the requester when its read completes
  function automatic void read_done(int unsigned master, read_rec rec, logic [3:0] rresp);
    track_e now;
    bit shared;
    bit passed;
    now    = state_of(master, rec.line);
    shared = rresp[dz_pkg::RrespIsShared];
    passed = rresp[dz_pkg::RrespPassDirty];
    if (rresp[1] && !passed) return;
    // A fill passed dirty with an error installs the line poisoned
    if (rresp[1]) begin
      if (rec.kind inside {C_READ_SHARED, C_READ_UNIQUE}) begin
        set_state(master, rec.line, (shared && rec.kind == C_READ_SHARED) ? T_PS : T_PU);
      end else begin
        fail(master, $sformatf("PassDirty with an error on a dataless read, line 0x%0h",
                               rec.line));
      end
      check_owners(master, rec.line);
      return;
    end
    case (rec.kind)
      C_READ_SHARED:   set_state(master, rec.line, shared ? (passed ? T_SD : T_S)
                                                          : (passed ? T_UD : T_U));
      C_READ_UNIQUE:   set_state(master, rec.line, passed ? T_UD : T_U);
      C_CLEAN_UNIQUE: begin
        if (now == T_S || now == T_SM) set_state(master, rec.line, T_U);
        else if (now == T_SD) set_state(master, rec.line, T_UD);
        else if (now == T_PS) set_state(master, rec.line, T_PU);
        else if (now == T_X) set_state(master, rec.line, T_UD);
      end
      C_MAKE_UNIQUE:   set_state(master, rec.line, T_UD);
      C_CLEAN_INVALID: set_state(master, rec.line, T_I);
      default: ;
    endcase
    if (rec.kind inside {C_READ_UNIQUE, C_CLEAN_UNIQUE, C_MAKE_UNIQUE, C_CLEAN_INVALID} && shared) begin
      fail(master, $sformatf("IsShared on a read that removes every other copy, line 0x%0h",
                             rec.line));
    end
    check_owners(master, rec.line);
  endfunction

  // Snoop response against the state the line had at the AC handshake
  function automatic void snoop_answer(int unsigned master, snoop_rec rec, logic [4:0] cr);
    bit was_unique;
    bit shared;
    bit passed;
    bit error;
    bit data;
    track_e now;
    track_e next;
    was_unique = cr[dz_pkg::CrWasUnique];
    shared     = cr[dz_pkg::CrIsShared];
    passed     = cr[dz_pkg::CrPassDirty];
    error      = cr[dz_pkg::CrError];
    data       = cr[dz_pkg::CrDataTransfer];

    if (rec.snoop[3:1] == 3'b111) begin
      if (cr != '0) fail(master, $sformatf("DVM snoop answered with CR %b", cr));
      return;
    end

    // A known poisoned line answers as the poisoned column gives. CBO_ZERO clears the poison
    // of a line held Unique without ACE traffic, so T_PU may also answer as UniqueDirty, and so
    // may T_X, which can be a poisoned line held Unique.
    if (rec.snapshot == T_X) begin
      bit keeps;
      track_e unpoisoned;
      now = state_of(master, rec.line);
      if (poisoned_fits(rec.snoop, was_unique, cr, keeps)) begin
        if (now != T_I && !keeps) set_state(master, rec.line, T_I);
        return;
      end
      unpoisoned = was_unique ? T_UD : T_SD;
      rec.snapshot = unpoisoned;
      if (now == T_X) set_state(master, rec.line, unpoisoned);
    end
    if (poisoned(rec.snapshot)) begin
      logic [4:0] expected;
      bit keeps;
      poisoned_entry(rec.snoop, rec.snapshot == T_PU, expected, keeps);
      now = state_of(master, rec.line);
      if (poisoned_fits(rec.snoop, rec.snapshot == T_PU, cr, keeps)) begin
        if (now != T_I && !keeps) set_state(master, rec.line, T_I);
        return;
      end
      if (rec.snapshot == T_PU) begin
        rec.snapshot = T_UD;
        if (now == T_PU) set_state(master, rec.line, T_UD);
      end else if (!rec.written_back) begin
        fail(master, $sformatf("snoop %b of poisoned Shared line 0x%0h answered CR %b, expected %b",
                               rec.snoop, rec.line, cr, expected));
      end
    end
    if (passed && !data) fail(master, "PassDirty without DataTransfer");
    if (was_unique && !unique_state(rec.snapshot)) begin
      fail(master, $sformatf("WasUnique for line 0x%0h that was not granted Unique", rec.line));
    end
    if (passed && !(dirty(rec.snapshot) || unique_state(rec.snapshot) || rec.snapshot == T_SM)) begin
      fail(master, $sformatf("PassDirty for line 0x%0h that cannot be dirty", rec.line));
    end
    case (rec.snoop)
      dz_pkg::AcSnoopReadOnce, dz_pkg::AcSnoopReadShared, dz_pkg::AcSnoopReadClean,
      dz_pkg::AcSnoopReadNotSharedDirty: begin
        // ReadShared takes a poisoned dirty line with PassDirty and Error
        if (passed && !(rec.snoop == dz_pkg::AcSnoopReadShared && error)) begin
          fail(master, $sformatf("PassDirty on snoop %b", rec.snoop));
        end
      end
      dz_pkg::AcSnoopReadUnique, dz_pkg::AcSnoopCleanInvalid: begin
        if (shared) fail(master, $sformatf("IsShared on invalidating snoop %b", rec.snoop));
      end
      dz_pkg::AcSnoopMakeInvalid: begin
        if (shared || data) fail(master, $sformatf("MakeInvalid answered with CR %b", cr));
      end
      dz_pkg::AcSnoopCleanShared: ;
      default: fail(master, $sformatf("unknown snoop %b", rec.snoop));
    endcase

    // Dirty data must leave with the snoop unless it went out as a WriteBack first
    if (dirty(rec.snapshot) && !data && !error && !rec.written_back &&
        rec.snoop != dz_pkg::AcSnoopMakeInvalid) begin
      fail(master, $sformatf("dirty line 0x%0h not supplied on snoop %b", rec.line, rec.snoop));
    end
    if (rec.evicted && dirty(rec.snapshot) && !passed && !rec.written_back &&
        rec.snoop != dz_pkg::AcSnoopMakeInvalid) begin
      fail(master, $sformatf("dirty line 0x%0h left by Evict", rec.line));
    end

    // A dirty line that keeps its copy with Error set has turned poisoned unseen. A Unique
    // line that may be dirty keeps T_U, because a clean one with an uncorrectable word answers
    // the same bits.
    now = state_of(master, rec.line);
    if (error && (dirty(rec.snapshot) || rec.snapshot == T_U) && now != T_I) begin
      bit keeps;
      if (poisoned_fits(rec.snoop, unique_state(rec.snapshot), cr, keeps) && keeps) begin
        if (!dirty(rec.snapshot)) return;
        if (!dirty_row_with_error(rec.snoop, unique_state(rec.snapshot), cr)) begin
          set_state(master, rec.line, unique_state(rec.snapshot) ? T_PU : T_PS);
          return;
        end
        // Both fit: a read snoop that leaves a line that is not poisoned Shared may leave a
        // poisoned one Unique
        if (rec.snoop != dz_pkg::AcSnoopReadOnce && unique_state(rec.snapshot)) begin
          set_state(master, rec.line, T_X);
          return;
        end
      end
    end
    case (rec.snoop)
      dz_pkg::AcSnoopReadUnique, dz_pkg::AcSnoopMakeInvalid: next = T_I;
      dz_pkg::AcSnoopCleanInvalid: next = T_I;
      dz_pkg::AcSnoopCleanShared: begin
        if (!shared) next = T_I;
        else if (error) next = now;
        else next = unique_state(now) ? T_U : (now == T_I ? T_I : T_S);
      end
      dz_pkg::AcSnoopReadOnce: begin
        if (!shared) next = T_I;
        else if (passed) next = unique_state(now) ? T_U : (now == T_I ? T_I : T_S);
        else next = now;
      end
      default: begin
        if (!shared || now == T_I) next = T_I;
        else if (dirty(now) && !passed) next = T_SD;
        else if ((now == T_U || now == T_SM) && data && !passed) next = T_SM;
        else next = T_S;
      end
    endcase
    if (now == T_I) next = T_I;
    set_state(master, rec.line, next);
  endfunction

  // End-of-test check, returns the number of problems
  function automatic int unsigned final_check();
    int unsigned problems;
    problems = error_count;
    for (int unsigned m = 0; m < NumMasters; m++) begin
      if (cd_bursts[m] != dt_responses[m]) begin
        $display("[ace_checker] master %0d: %0d CD bursts for %0d DataTransfer responses", m,
                 cd_bursts[m], dt_responses[m]);
        problems++;
      end
      if (w_bursts[m].size() != 0 || w_count[m] != 0) begin
        $display("[ace_checker] master %0d: W data without a write", m);
        problems++;
      end
    end
    return problems;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned m = 0; m < NumMasters; m++) begin
        reads[m].delete();
        rack_due[m].delete();
        writes[m].delete();
        wack_due[m].delete();
        w_bursts[m].delete();
        snoops[m].delete();
        line_open[m].delete();
        track[m].delete();
        snoop_run_start[m].delete();
        snoop_seen[m].delete();
        aw_waiting[m]   = 1'b0;
        w_count[m]      = 0;
        cd_count[m]     = 0;
        cd_bursts[m]    = 0;
        dt_responses[m] = 0;
      end
      cycle <= cycle + 1;
    end else begin
      cycle <= cycle + 1;
      for (int unsigned m = 0; m < NumMasters; m++) begin
        ace_req_t req;
        ace_rsp_t rsp;
        req = ace_req_i[m];
        rsp = ace_rsp_i[m];

        // RACK, which may come in the cycle of the next AR to its line
        if (req.rack) begin
          if (rack_due[m].size() == 0) begin
            fail(m, "RACK with no completed read");
          end else begin
            read_rec rec;
            rec = rack_due[m].pop_front();
            if (rec.kind != C_NONE) line_open[m].delete(rec.line);
            if (rack_bound_check && !rec.late && cycle - rec.last_cycle > RackBound) begin
              fail(m, $sformatf("RACK %0d cycles after the last R beat (ID %0d), bound %0d",
                                cycle - rec.last_cycle, rec.id, RackBound));
            end
          end
        end

        // AR
        if (req.ar_valid && rsp.ar_ready) begin
          read_rec rec;
          rec      = new();
          rec.id   = req.ar.id;
          rec.line = line_of(req.ar.addr);
          rec.kind = read_kind(req.ar.snoop, req.ar.domain);
          rec.len  = req.ar.len;
          if (req.ar.snoop[3:1] == 3'b111) rec.kind = C_NONE;
          if (rec.kind != C_NONE) begin
            check_shape(m, "AR", rec.kind, req.ar.addr, req.ar.len, req.ar.size, req.ar.burst,
                        req.ar.bar);
            if (line_open[m].exists(rec.line)) begin
              fail(m, $sformatf("second transaction to line 0x%0h outstanding", rec.line));
            end
            line_open[m][rec.line] = 1'b1;
          end
          reads[m].push_back(rec);
        end

        // R
        if (rsp.r_valid && req.r_ready) begin
          int found;
          found = -1;
          foreach (reads[m][i]) begin
            if (reads[m][i].id == rsp.r.id) begin
              found = i;
              break;
            end
          end
          if (found < 0) begin
            fail(m, $sformatf("R with ID %0d and no read outstanding", rsp.r.id));
          end else begin
            read_rec rec;
            rec = reads[m][found];
            rec.beats++;
            rec.first_beat = 1'b1;
            if (rsp.r.last) begin
              rec.last_cycle = cycle;
              reads[m].delete(found);
              rack_due[m].push_back(rec);
              if (rec.kind != C_NONE) read_done(m, rec, rsp.r.resp);
            end
          end
        end

        // AWVALID OF A WRITE AGAINST SNOOPS OF ITS LINE WAITING FOR CR
        if (snoop_write_check && req.aw_valid && !aw_waiting[m] &&
            write_kind(req.aw.snoop, req.aw.domain) != C_NONE) begin
          addr_t line;
          line = line_of(req.aw.addr);
          foreach (snoops[m][i]) begin
            if (snoops[m][i].line == line && snoops[m][i].snoop[3:1] != 3'b111 &&
                snoops[m][i].ac_cycle < cycle &&
                snoops[m][i].ac_cycle - snoop_run_start[m][line] + 2 < SnoopHoldCycles) begin
              fail(m, $sformatf("AWVALID of write AWSNOOP %b to line 0x%0h while the snoop %b of its AC handshake in cycle %0d waits for CR",
                                req.aw.snoop, line, snoops[m][i].snoop, snoops[m][i].ac_cycle));
            end
          end
        end
        aw_waiting[m] = req.aw_valid && !rsp.aw_ready;

        // AW
        if (req.aw_valid && rsp.aw_ready) begin
          write_rec rec;
          rec            = new();
          rec.id         = req.aw.id;
          rec.line       = line_of(req.aw.addr);
          rec.kind       = write_kind(req.aw.snoop, req.aw.domain);
          rec.len        = req.aw.len;
          rec.needs_data = rec.kind != C_EVICT;
          if (!rec.needs_data) begin
            rec.data_in    = 1'b1;
            rec.data_cycle = cycle;
            rec.stall_mark = b_stalls[m];
          end
          if (rec.kind != C_NONE) begin
            track_e state;
            check_shape(m, "AW", rec.kind, req.aw.addr, req.aw.len, req.aw.size, req.aw.burst,
                        req.aw.bar);
            if (line_open[m].exists(rec.line)) begin
              fail(m, $sformatf("second transaction to line 0x%0h outstanding", rec.line));
            end
            line_open[m][rec.line] = 1'b1;
            state = state_of(m, rec.line);
            foreach (snoops[m][i]) begin
              if (snoops[m][i].line == rec.line) begin
                if (rec.kind == C_EVICT) snoops[m][i].evicted = 1'b1;
                else snoops[m][i].written_back = 1'b1;
              end
            end
            if (rec.kind == C_EVICT && dirty(state)) begin
              bit pending;
              pending = 1'b0;
              foreach (snoops[m][i]) pending |= snoops[m][i].line == rec.line;
              if (!pending) fail(m, $sformatf("Evict of dirty line 0x%0h", rec.line));
            end
            if (state == T_PS && rec.kind != C_EVICT) begin
              fail(m, $sformatf("poisoned line 0x%0h written back", rec.line));
            end
            if (rec.kind == C_WRITE_CLEAN) begin
              if (state == T_UD || state == T_PU) set_state(m, rec.line, T_U);
              if (state inside {T_SD, T_SM, T_PS, T_X}) set_state(m, rec.line, T_S);
            end else begin
              set_state(m, rec.line, T_I);
            end
          end
          writes[m].push_back(rec);
        end

        // W
        if (req.w_valid && rsp.w_ready) begin
          w_count[m]++;
          if (req.w.last) begin
            w_bursts[m].push_back(w_count[m]);
            w_count[m] = 0;
          end
        end
        foreach (writes[m][i]) begin
          if (!writes[m][i].needs_data || writes[m][i].data_in) continue;
          if (w_bursts[m].size() == 0) break;
          begin
            int unsigned beats;
            beats = w_bursts[m].pop_front();
            if (beats != writes[m][i].len + 1) begin
              fail(m, $sformatf("write burst of %0d beats for AWLEN %0d", beats, writes[m][i].len));
            end
            writes[m][i].data_in    = 1'b1;
            writes[m][i].data_cycle = cycle;
            writes[m][i].stall_mark = b_stalls[m];
          end
        end

        // B
        if (rsp.b_valid && !req.b_ready) b_stalls[m]++;
        if (rsp.b_valid && req.b_ready) begin
          int found;
          found = -1;
          foreach (writes[m][i]) begin
            if (writes[m][i].id == rsp.b.id) begin
              found = i;
              break;
            end
          end
          if (found < 0) begin
            fail(m, $sformatf("B with ID %0d and no write outstanding", rsp.b.id));
          end else begin
            write_rec rec;
            rec = writes[m][found];
            if (!rec.data_in) begin
              fail(m, "B before the last W beat");
            end else if (b_bound_check &&
                         cycle - rec.data_cycle - (b_stalls[m] - rec.stall_mark) > b_bound) begin
              fail(m, $sformatf("B %0d cycles after the last W beat", cycle - rec.data_cycle));
            end
            writes[m].delete(found);
            wack_due[m].push_back(rec);
            if (rec.kind != C_NONE) line_open[m].delete(rec.line);
          end
        end

        // A RACK still owed past the bound is reported once, so a missing RACK fails too
        if (rack_bound_check && rack_due[m].size() != 0 && !rack_due[m][0].late &&
            cycle - rack_due[m][0].last_cycle > RackBound) begin
          fail(m, $sformatf("no RACK %0d cycles after the last R beat (ID %0d), bound %0d",
                            cycle - rack_due[m][0].last_cycle, rack_due[m][0].id, RackBound));
          rack_due[m][0].late = 1'b1;
        end

        // WACK
        if (req.wack) begin
          if (wack_due[m].size() == 0) fail(m, "WACK with no completed write");
          else void'(wack_due[m].pop_front());
        end

        // AC
        if (rsp.ac_valid && req.ac_ready) begin
          snoop_rec rec;
          rec          = new();
          rec.line     = line_of(rsp.ac.addr);
          rec.snoop    = rsp.ac.snoop;
          rec.snapshot = state_of(m, rec.line);
          rec.ac_cycle = cycle;
          if (rec.snoop[3:1] != 3'b111) begin
            bit queued;
            queued = 1'b0;
            foreach (snoops[m][i]) queued |= snoops[m][i].line == rec.line;
            if (!queued && (!snoop_seen[m].exists(rec.line) ||
                            cycle - snoop_seen[m][rec.line] > SnoopRunGap)) begin
              snoop_run_start[m][rec.line] = cycle;
            end
            snoop_seen[m][rec.line] = cycle;
            foreach (rack_due[m][i]) begin
              if (rack_due[m][i].line == rec.line && rack_due[m][i].kind != C_NONE) begin
                fail(m, $sformatf("snoop to line 0x%0h before its RACK", rec.line));
              end
            end
            foreach (reads[m][i]) begin
              if (reads[m][i].line == rec.line && reads[m][i].first_beat &&
                  reads[m][i].kind != C_NONE) begin
                fail(m, $sformatf("snoop to line 0x%0h during its R beats", rec.line));
              end
            end
          end
          snoops[m].push_back(rec);
        end

        // CR
        if (req.cr_valid && rsp.cr_ready) begin
          if (snoops[m].size() == 0) begin
            fail(m, "CR with no snoop outstanding");
          end else begin
            snoop_rec rec;
            rec = snoops[m].pop_front();
            snoop_seen[m][rec.line] = cycle;
            snoop_answer(m, rec, req.cr.resp);
            if (req.cr.resp[dz_pkg::CrDataTransfer]) dt_responses[m]++;
          end
        end

        // CD
        if (req.cd_valid && rsp.cd_ready) begin
          cd_count[m]++;
          if (req.cd.last != (cd_count[m] == Beats)) begin
            fail(m, $sformatf("CDLAST %0b on beat %0d of %0d", req.cd.last, cd_count[m], Beats));
          end
          if (req.cd.last || cd_count[m] == Beats) begin
            cd_count[m] = 0;
            cd_bursts[m]++;
            if (cd_bursts[m] > dt_responses[m] + longint'(snoops[m].size())) begin
              fail(m, "CD data beyond the snoops answered with DataTransfer");
            end
          end
        end
        if (cd_bursts[m] > dt_responses[m] && snoops[m].size() == 0) begin
          fail(m, "CD data without a DataTransfer response");
          cd_bursts[m] = dt_responses[m];
        end
      end
    end
  end

  // ASSERTIONS
  for (genvar m = 0; m < NumMasters; m++) begin : gen_port
    ar_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      ace_req_i[m].ar_valid && !ace_rsp_i[m].ar_ready |=>
        ace_req_i[m].ar_valid && $stable(ace_req_i[m].ar))
      else $error("[ace_checker] master %0d: AR changed before its handshake", m);
    aw_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      ace_req_i[m].aw_valid && !ace_rsp_i[m].aw_ready |=>
        ace_req_i[m].aw_valid && $stable(ace_req_i[m].aw))
      else $error("[ace_checker] master %0d: AW changed before its handshake", m);
    w_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      ace_req_i[m].w_valid && !ace_rsp_i[m].w_ready |=>
        ace_req_i[m].w_valid && $stable(ace_req_i[m].w))
      else $error("[ace_checker] master %0d: W changed before its handshake", m);
    cr_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      ace_req_i[m].cr_valid && !ace_rsp_i[m].cr_ready |=>
        ace_req_i[m].cr_valid && $stable(ace_req_i[m].cr))
      else $error("[ace_checker] master %0d: CR changed before its handshake", m);
    cd_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      ace_req_i[m].cd_valid && !ace_rsp_i[m].cd_ready |=>
        ace_req_i[m].cd_valid && $stable(ace_req_i[m].cd))
      else $error("[ace_checker] master %0d: CD changed before its handshake", m);

    // Every valid and ready of the cache is low in reset
    quiet_in_reset : assert property (@(posedge clk_i)
      !rst_ni |-> !(ace_req_i[m].ar_valid || ace_req_i[m].aw_valid || ace_req_i[m].w_valid ||
                    ace_req_i[m].cr_valid || ace_req_i[m].cd_valid || ace_req_i[m].r_ready ||
                    ace_req_i[m].b_ready || ace_req_i[m].ac_ready || ace_req_i[m].rack ||
                    ace_req_i[m].wack))
      else $error("[ace_checker] master %0d: valid, ready, RACK or WACK high in reset", m);

    no_x_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !$isunknown({ace_req_i[m].ar_valid, ace_req_i[m].aw_valid, ace_req_i[m].w_valid,
                   ace_req_i[m].cr_valid, ace_req_i[m].cd_valid, ace_req_i[m].rack,
                   ace_req_i[m].wack}))
      else $error("[ace_checker] master %0d: unknown valid", m);
  end

endmodule
