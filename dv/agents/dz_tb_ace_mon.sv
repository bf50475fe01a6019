// ACE port monitor of one cache: line-state model checked against snoop responses, and statistics.
module dz_tb_ace_mon #(
  parameter dz_pkg::dz_cfg_t Cfg = dz_pkg::DzL1Default,
  parameter int unsigned Index = 0,
  parameter type ace_req_t = logic,
  parameter type ace_rsp_t = logic,
  parameter bit  SilentPoison = 1'b0  // a dirty line may turn poisoned without ACE traffic
) (
  input logic     clk_i,
  input logic     rst_ni,
  input ace_req_t ace_req_i,
  input ace_rsp_t ace_rsp_i
);

  import dz_pkg::*;
  import dz_tb_pkg::*;

  localparam int unsigned OffsetBits = dz_offset_bits(Cfg);
  localparam int unsigned Ids = 1 << Cfg.ace_id_bits;

  typedef enum int {
    HELD_I,
    HELD_S,
    HELD_U
  } held_e;

  // What this cache may hold, as far as its own ACE traffic shows. Clean lines may be
  // dropped silently, so I is exact while S and U are upper bounds.
  typedef struct {
    held_e held;
    bit    dirty;      // certainly dirty
    bit    may_dirty;
    bit    poisoned;
  } line_t;

  typedef struct {
    bit    valid;
    addr_t line;
    int    kind;       // 0 read, 1 CleanUnique, 2 MakeUnique, 3 other
  } rd_t;

  line_t  lines[addr_t];
  rd_t    reads[Ids];
  addr_t  aw_line[$];
  logic [2:0] aw_snoop[$];
  addr_t  ac_line[$];
  logic [3:0] ac_snoop[$];
  longint ac_cycle[$];
  bit     cr_seen;

  function automatic addr_t line_of(logic [63:0] addr);
    return (addr >> OffsetBits) << OffsetBits;
  endfunction

  function automatic line_t get(addr_t line);
    line_t l;
    if (lines.exists(line)) begin
      return lines[line];
    end
    l.held = HELD_I;
    l.dirty = 0;
    l.may_dirty = 0;
    l.poisoned = 0;
    return l;
  endfunction

  // TRANSACTION NAMES
  function automatic string ar_name(logic [3:0] snoop, logic [1:0] domain);
    if (domain == AxDomainNonShareable || domain == AxDomainSystem) begin
      return (snoop == ArSnoopDvmComplete) ? "DvmComplete" : "ReadNoSnoop";
    end
    case (snoop)
      ArSnoopReadOnce:     return "ReadOnce";
      ArSnoopReadShared:   return "ReadShared";
      ArSnoopReadClean:    return "ReadClean";
      ArSnoopReadNotSharedDirty: return "ReadNotSharedDirty";
      ArSnoopReadUnique:   return "ReadUnique";
      ArSnoopCleanUnique:  return "CleanUnique";
      ArSnoopMakeUnique:   return "MakeUnique";
      ArSnoopCleanShared:  return "CleanShared";
      ArSnoopCleanInvalid: return "CleanInvalid";
      ArSnoopMakeInvalid:  return "MakeInvalid";
      ArSnoopDvmComplete:  return "DvmComplete";
      default:             return $sformatf("ArSnoop%b", snoop);
    endcase
  endfunction

  function automatic string aw_name(logic [2:0] snoop, logic [1:0] domain);
    if (domain == AxDomainNonShareable || domain == AxDomainSystem) begin
      return "WriteNoSnoop";
    end
    case (snoop)
      AwSnoopWriteBack:  return "WriteBack";
      AwSnoopWriteClean: return "WriteClean";
      AwSnoopEvict:      return "Evict";
      default:           return $sformatf("AwSnoop%b", snoop);
    endcase
  endfunction

  // SNOOP RESPONSE CHECK
  typedef enum int {
    ST_I,
    ST_SC,
    ST_SD,
    ST_UC,
    ST_UD,
    ST_PD
  } state_e;

  localparam logic [4:0] CrW = 5'b10000;
  localparam logic [4:0] CrS = 5'b01000;
  localparam logic [4:0] CrP = 5'b00100;
  localparam logic [4:0] CrE = 5'b00010;
  localparam logic [4:0] CrD = 5'b00001;

  // Snoop response table of the specification: CR bits and the state left behind
  function automatic void table_entry(logic [3:0] snoop, state_e state, output logic [4:0] cr,
                                      output state_e next);
    cr = '0;
    next = state;
    if (state == ST_I) begin
      return;
    end
    case (snoop)
      AcSnoopReadOnce: begin
        cr = (state == ST_UC || state == ST_UD) ? (CrW | CrS | CrD) :
             (state == ST_PD) ? (CrW | CrS | CrE | CrD) : (CrS | CrD);
      end
      AcSnoopReadShared, AcSnoopReadClean, AcSnoopReadNotSharedDirty: begin
        case (state)
          ST_SC, ST_SD: cr = CrS | CrD;
          ST_UC: begin cr = CrW | CrS | CrD; next = ST_SC; end
          ST_UD: begin cr = CrW | CrS | CrD; next = ST_SD; end
          default: begin
            if (snoop == AcSnoopReadShared) begin
              cr = CrW | CrP | CrE | CrD;
              next = ST_I;
            end else begin
              cr = CrW | CrS | CrE | CrD;
            end
          end
        endcase
      end
      AcSnoopReadUnique: begin
        next = ST_I;
        case (state)
          ST_SC:   cr = CrD;
          ST_SD:   cr = CrP | CrD;
          ST_UC:   cr = CrW | CrD;
          ST_UD:   cr = CrW | CrP | CrD;
          default: cr = CrW | CrP | CrE | CrD;
        endcase
      end
      AcSnoopCleanInvalid: begin
        next = ST_I;
        case (state)
          ST_SC:   cr = '0;
          ST_SD:   cr = CrP | CrD;
          ST_UC:   cr = CrW;
          ST_UD:   cr = CrW | CrP | CrD;
          default: begin cr = CrW | CrE; next = ST_PD; end
        endcase
      end
      AcSnoopMakeInvalid: begin
        next = ST_I;
        cr = (state == ST_SC || state == ST_SD) ? '0 : CrW;
      end
      AcSnoopCleanShared: begin
        case (state)
          ST_SC:   cr = CrS;
          ST_SD:   begin cr = CrS | CrP | CrD; next = ST_SC; end
          ST_UC:   cr = CrW | CrS;
          ST_UD:   begin cr = CrW | CrS | CrP | CrD; next = ST_UC; end
          default: cr = CrW | CrS | CrE | CrD;
        endcase
      end
      default: ;
    endcase
  endfunction

  // States the cache may really be in: clean lines may have been dropped without a trace
  function automatic void possible(line_t l, ref state_e states[$]);
    states.delete();
    if (l.poisoned) begin
      states.push_back(ST_PD);
      return;
    end
    if (SilentPoison && l.may_dirty) states.push_back(ST_PD);
    case (l.held)
      HELD_S: begin
        if (l.dirty) begin
          states.push_back(ST_SD);
        end else begin
          if (l.may_dirty) states.push_back(ST_SD);
          states.push_back(ST_SC);
          states.push_back(ST_I);
        end
      end
      HELD_U: begin
        states.push_back(ST_UD);
        if (!l.dirty) begin
          states.push_back(ST_UC);
          states.push_back(ST_I);
        end
      end
      default: states.push_back(ST_I);
    endcase
  endfunction

  function automatic line_t line_from(state_e state);
    line_t l;
    l.held = (state == ST_SC || state == ST_SD) ? HELD_S :
             (state == ST_UC || state == ST_UD) ? HELD_U : HELD_I;
    l.dirty = (state == ST_SD || state == ST_UD);
    l.may_dirty = l.dirty || (l.held == HELD_U);
    l.poisoned = (state == ST_PD);
    if (l.poisoned) begin
      l.held = HELD_U;
      l.dirty = 1;
      l.may_dirty = 1;
    end
    return l;
  endfunction

  function automatic void check_cr(addr_t line, logic [3:0] snoop, logic [4:0] resp);
    line_t l;
    state_e states[$];
    string allowed;
    bit matched;
    l = get(line);
    possible(l, states);
    stats_snoop_resp(Index, resp);
    allowed = "";
    matched = 0;
    foreach (states[k]) begin
      logic [4:0] cr;
      state_e next;
      table_entry(snoop, states[k], cr, next);
      allowed = {allowed, $sformatf(" %s:%b", states[k].name(), cr)};
      if (resp == cr) begin
        line_t n;
        n = line_from(next);
        if (!matched) begin
          lines[line] = n;
        end else begin
          if (n.held > lines[line].held) lines[line].held = n.held;
          lines[line].dirty = lines[line].dirty && n.dirty;
          lines[line].may_dirty = lines[line].may_dirty || n.may_dirty;
        end
        matched = 1;
      end
    end
    if (!matched) begin
      fail($sformatf("cache %0d: snoop %b to line %h answered CR %b, allowed (WSPED)%s", Index,
                     snoop, line, resp, allowed));
      lines[line] = line_from(ST_I);
    end
  endfunction

  // OBSERVATION
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lines.delete();
      aw_line.delete();
      aw_snoop.delete();
      ac_line.delete();
      ac_snoop.delete();
      ac_cycle.delete();
      cr_seen = 0;
      for (int i = 0; i < Ids; i++) begin
        reads[i].valid = 0;
      end
    end else begin
      // AR
      if (ace_req_i.ar_valid && ace_rsp_i.ar_ready) begin
        int id;
        id = int'(ace_req_i.ar.id);
        stats_ar(Index);
        reads[id].valid = 1;
        reads[id].line = line_of(64'(ace_req_i.ar.addr));
        reads[id].kind = 3;
        stats_txn(Index, ar_name(ace_req_i.ar.snoop, ace_req_i.ar.domain));
        if (ace_req_i.ar.domain == AxDomainInner || ace_req_i.ar.domain == AxDomainOuter) begin
          case (ace_req_i.ar.snoop)
            ArSnoopReadShared, ArSnoopReadClean, ArSnoopReadNotSharedDirty,
            ArSnoopReadUnique: reads[id].kind = 0;
            ArSnoopCleanUnique: reads[id].kind = 1;
            ArSnoopMakeUnique: reads[id].kind = 2;
            default: reads[id].kind = 3;
          endcase
        end
      end

      // R
      if (ace_rsp_i.r_valid && ace_req_i.r_ready) begin
        int id;
        id = int'(ace_rsp_i.r.id);
        stats_r(Index);
        if (ace_rsp_i.r.last && reads[id].valid) begin
          line_t l;
          l = get(reads[id].line);
          if (ace_rsp_i.r.resp[1:0] == RespOkay || ace_rsp_i.r.resp[1:0] == RespExOkay) begin
            case (reads[id].kind)
              0: begin
                l.poisoned = 0;
                l.held = ace_rsp_i.r.resp[RrespIsShared] ? HELD_S : HELD_U;
                l.dirty = ace_rsp_i.r.resp[RrespPassDirty];
                l.may_dirty = l.dirty || (l.held == HELD_U);
              end
              1: begin
                if (l.held != HELD_I) begin
                  l.held = HELD_U;
                  l.may_dirty = 1;
                end
              end
              2: begin
                l.poisoned = 0;
                l.held = HELD_U;
                l.dirty = 1;
                l.may_dirty = 1;
              end
              default: ;
            endcase
          end else if (ace_rsp_i.r.resp[RrespPassDirty]) begin
            // poisoned data passed dirty stays here as a poisoned line
            l.held = HELD_U;
            l.dirty = 1;
            l.may_dirty = 1;
            l.poisoned = 1;
          end
          lines[reads[id].line] = l;
          reads[id].valid = 0;
        end
      end

      // AW
      if (ace_req_i.aw_valid && ace_rsp_i.aw_ready) begin
        addr_t line;
        line_t l;
        line = line_of(64'(ace_req_i.aw.addr));
        stats_txn(Index, aw_name(ace_req_i.aw.snoop, ace_req_i.aw.domain));
        if (ace_req_i.aw.domain == AxDomainInner || ace_req_i.aw.domain == AxDomainOuter) begin
          l = get(line);
          case (ace_req_i.aw.snoop)
            AwSnoopWriteBack, AwSnoopEvict: begin
              if (ace_req_i.aw.snoop == AwSnoopEvict && l.dirty) begin
                fail($sformatf("cache %0d: Evict of dirty line %h", Index, line));
              end
              if (l.held == HELD_I) begin
                fail($sformatf("cache %0d: %s of line %h that it cannot hold", Index,
                               ace_req_i.aw.snoop == AwSnoopEvict ? "Evict" : "WriteBack", line));
              end
              l.held = HELD_I;
              l.dirty = 0;
              l.may_dirty = 0;
              l.poisoned = 0;
            end
            AwSnoopWriteClean: begin
              if (l.held == HELD_I) begin
                fail($sformatf("cache %0d: WriteClean of line %h that it cannot hold", Index,
                               line));
              end
              l.dirty = 0;
              l.may_dirty = (l.held == HELD_U);
            end
            default: ;
          endcase
          lines[line] = l;
        end
      end

      // AC and CR
      if (ace_rsp_i.ac_valid && ace_req_i.ac_ready) begin
        ac_line.push_back(line_of(64'(ace_rsp_i.ac.addr)));
        ac_snoop.push_back(ace_rsp_i.ac.snoop);
        ac_cycle.push_back(cycle);
      end
      if (ace_req_i.cr_valid && ac_cycle.size() != 0 && !cr_seen) begin
        stats_snoop_latency(Index, cycle - ac_cycle[0]);
        cr_seen = 1;
      end
      if (ace_req_i.cr_valid && ace_rsp_i.cr_ready) begin
        if (ac_line.size() == 0) begin
          fail($sformatf("cache %0d: CR without a snoop", Index));
        end else begin
          if (ac_snoop[0] != AcSnoopDvmMessage && ac_snoop[0] != AcSnoopDvmComplete) begin
            check_cr(ac_line[0], ac_snoop[0], ace_req_i.cr.resp);
          end
          void'(ac_line.pop_front());
          void'(ac_snoop.pop_front());
          void'(ac_cycle.pop_front());
        end
        cr_seen = 0;
      end
    end
  end

  // PORT RULES
  // Every valid and ready of the cache, RACK and WACK are low in reset
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (ace_req_i.ar_valid !== 1'b0 || ace_req_i.aw_valid !== 1'b0 ||
          ace_req_i.w_valid !== 1'b0 || ace_req_i.r_ready !== 1'b0 ||
          ace_req_i.b_ready !== 1'b0 || ace_req_i.ac_ready !== 1'b0 ||
          ace_req_i.cr_valid !== 1'b0 || ace_req_i.cd_valid !== 1'b0 ||
          ace_req_i.rack !== 1'b0 || ace_req_i.wack !== 1'b0) begin
        fail($sformatf("cache %0d: ACE valid, ready, RACK or WACK high in reset", Index));
      end
    end
  end

endmodule
