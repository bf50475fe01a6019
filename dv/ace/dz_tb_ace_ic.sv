// Behavioral ACE interconnect and memory for 1 to 4 caches, set up by plusargs (+ace_mode=random|fast|fixed, +ace_seed, +ace_b_lat, +ace_cd_hold, +ace_wb_snoop, +ace_wb_snoop_gap, +ace_cr_bound, +snoop_stream and its phases) or by its tasks and reached by hierarchical calls for backdoor memory, errors, snoops and statistics.
module dz_tb_ace_ic #(
  parameter dz_pkg::dz_cfg_t Cfg        = dz_pkg::DzL1Default,
  parameter int unsigned     NumMasters = 2,
  parameter type             ace_req_t  = logic,
  parameter type             ace_rsp_t  = logic,
  parameter bit              Checker    = 1'b1
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  ace_req_t [NumMasters-1:0] ace_req_i,
  output ace_rsp_t [NumMasters-1:0] ace_rsp_o
);

  // WIDTHS
  localparam int unsigned LineBytes  = Cfg.line_bytes;
  localparam int unsigned BusBytes   = Cfg.ace_data_bits / 8;
  localparam int unsigned Beats      = LineBytes / BusBytes;
  localparam int unsigned OffsetBits = $clog2(LineBytes);
  localparam int unsigned BusSize    = $clog2(BusBytes);
  localparam int unsigned AddrBits   = Cfg.pa_bits;
  localparam int unsigned DataBits   = Cfg.ace_data_bits;
  localparam int unsigned IdBits     = Cfg.ace_id_bits;
  localparam int unsigned Phantom    = NumMasters;  // requester index of phantom snoops

  typedef logic [AddrBits-1:0] addr_t;
  typedef logic [DataBits-1:0] data_t;
  typedef logic [BusBytes-1:0] strb_t;
  typedef logic [LineBytes*8-1:0] line_t;
  typedef logic [IdBits-1:0] id_t;

  if (NumMasters < 1 || NumMasters > 4) begin : gen_masters_illegal
    $error("dz_tb_ace_ic: NumMasters must be 1 to 4");
  end

  // TRANSACTION KINDS
  typedef enum int {
    K_READ_NO_SNOOP,
    K_READ_ONCE,
    K_READ_CLEAN,
    K_READ_NOT_SHARED_DIRTY,
    K_READ_SHARED,
    K_READ_UNIQUE,
    K_CLEAN_UNIQUE,
    K_MAKE_UNIQUE,
    K_CLEAN_SHARED,
    K_CLEAN_INVALID,
    K_MAKE_INVALID,
    K_DVM_COMPLETE,
    K_DVM_MESSAGE,
    K_READ_UNSUPPORTED
  } read_kind_e;

  typedef enum int {
    K_WRITE_NO_SNOOP,
    K_WRITE_BACK,
    K_WRITE_CLEAN,
    K_EVICT,
    K_WRITE_UNSUPPORTED
  } write_kind_e;

  typedef enum int {
    MODE_RANDOM,
    MODE_FAST,
    MODE_FIXED
  } mode_e;

  // Read, coherent or not, and phantom snoop rounds
  class read_txn;
    int unsigned master;
    id_t         id;
    addr_t       addr;
    int unsigned len;
    int unsigned size;
    logic [1:0]  burst;
    logic        lock;
    read_kind_e  kind;
    longint      ar_cycle;
    addr_t       line;
    bit          coherent;
    bit          locked;
    bit          resolved;
    int unsigned snoops_open;
    logic [4:0]  cr_or;
    int unsigned pass_dirty_count;
    bit          have_data;
    bit          data_dirty;
    line_t       snoop_data;
    bit          cr_error;
    logic [3:0]  rresp;
    longint      ready_cycle;
    data_t       beat_data[$];
    int unsigned beat;
    logic [3:0]  phantom_snoop;
    line_t       phantom_write;
    bit          phantom_has_write;
    int unsigned snoop_delay;  // extra cycles before its snoops are offered
    int unsigned dirty_master;  // snooped master that passed dirty data
    bit [3:0]    wrote_line;  // masters whose write of the line completed during the round
    bit          stream;  // round of the periodic snoop stream
  endclass

  class write_txn;
    int unsigned master;
    id_t         id;
    addr_t       addr;
    int unsigned len;
    int unsigned size;
    logic [1:0]  burst;
    logic        lock;
    write_kind_e kind;
    longint      aw_cycle;
    bit          needs_data;
    data_t       data[$];
    strb_t       strb[$];
    bit          done;
    longint      done_cycle;
    longint      ready_cycle;
    logic [1:0]  bresp;
  endclass

  class snoop_txn;
    read_txn     parent;
    int unsigned master;
    addr_t       addr;
    logic [3:0]  snoop;
    longint      send_cycle;
    longint      ac_cycle;
    bit          dvm;
    bit          dvm_sync;
    logic [4:0]  cr;
    int unsigned raw_id;
    bit          write_met;  // an AW of its line was taken between its AC and its CR
  endclass

  class w_beat;
    data_t data;
    strb_t strb;
    logic  last;
  endclass

  // Snoop latency record
  typedef struct {
    logic [3:0] snoop;
    addr_t      addr;
    longint     ac_cycle;
    int         latency;
  } snoop_stat_t;

  // Phantom round record, for tests that follow memory
  typedef struct {
    addr_t      line;
    logic [3:0] snoop;
    bit         took_dirty;
    bit         error;
    longint     cycle;
    bit         has_data;
    line_t      data;
  } phantom_rec_t;

  // Answer of a raw snoop, for tests that check the CR and CD of each
  typedef struct {
    int unsigned id;
    int unsigned master;
    addr_t       line;
    logic [3:0]  snoop;
    logic [4:0]  cr;
    line_t       data;
  } raw_rec_t;

  // Error event record
  typedef struct {
    int unsigned master;
    bit          write;
    addr_t       addr;
    logic [1:0]  resp;
    longint      cycle;
  } err_rec_t;

  // Directed error injection
  typedef struct {
    int unsigned master;
    addr_t       line;
    logic [1:0]  resp;
  } inject_t;

  // SETTINGS
  mode_e       mode;
  int unsigned rd_lat_min;
  int unsigned rd_lat_max;
  int unsigned dev_lat_min;
  int unsigned dev_lat_max;
  int unsigned b_lat_min;
  int unsigned b_lat_max;
  int unsigned ready_pct;
  int unsigned gap_pct;
  int unsigned snoop_delay_max;
  int unsigned r_err_permille;
  bit          errors_spare_make_unique;  // no random R error on a MakeUnique after its snoops
  int unsigned b_err_permille;
  int unsigned phantom_permille;
  int unsigned phantom_max_open;
  int unsigned phantom_kinds = 5;  // the last two (ReadClean, ReadNotSharedDirty) are optional
  bit          w_hold;            // WREADY low on every port
  bit          aw_hold[NumMasters];  // AWREADY low on that port
  bit          cr_hold[NumMasters];  // CRREADY low on that port
  bit          cd_hold[NumMasters];  // CDREADY low on that port
  int unsigned cd_hold_cycles;       // CDREADY low this long after each CR with DataTransfer
  longint      cd_hold_until[NumMasters];
  int          b_lat_fixed;          // B this many cycles after the last W beat, when positive
  int unsigned wb_snoop_pct;         // WriteBacks followed by a ReadShared snoop of their line
  int unsigned wb_snoop_gap;         // cycles from the WriteBack's AW handshake to that AC
  int unsigned cr_bound;             // CR latency checked against this bound when nonzero
  int          trace_master;         // handshakes of this master printed, from trace_from on
  longint      trace_from;
  longint      trace_to;
  addr_t       dev_base;
  addr_t       dev_size;
  bit          mem_zero_default;
  bit          verbose;
  addr_t       phantom_addrs[$];
  inject_t     r_inject[$];
  inject_t     r_force[$];      // whole RRESP of the next coherent read of a line
  logic [1:0]  r_force_top[$];  // IsShared and PassDirty of each r_force entry
  inject_t     b_inject[$];
  logic [63:0] rng_state;

  // STATE
  // A variable loop bound keeps the compiler from unrolling the byte loops at every call.
  int unsigned line_bytes = LineBytes;
  longint      cycle = 0;
  int unsigned error_count = 0;
  line_t       mem[addr_t];
  bit          line_lock[addr_t];
  read_txn     round_open[addr_t];  // coherent round of each line until it is resolved
  read_txn     coh_wait[$];
  read_txn     rd_list[NumMasters][$];
  read_txn     rack_q[NumMasters][$];
  read_txn     r_cur[NumMasters];
  write_txn    wr_list[NumMasters][$];
  write_txn    wack_q[NumMasters][$];
  write_txn    b_cur[NumMasters];
  w_beat       w_buf[NumMasters][$];
  snoop_txn    ac_q[NumMasters][$];
  snoop_txn    ac_cur[NumMasters];
  snoop_txn    cr_wait[NumMasters][$];
  snoop_txn    cd_wait[NumMasters][$];
  data_t       cd_buf[NumMasters][$];
  logic        cd_last_buf[NumMasters][$];
  addr_t       excl_addr[longint];
  int unsigned excl_bytes[longint];
  int unsigned dvm_sync_open[NumMasters];
  int unsigned phantom_open;

  // SNOOP STREAM
  // In an on phase AC is offered only in the first stream_k cycles of every stream_n, and
  // rounds are started so that a snoop is ready for every such cycle. Rounds keep the line
  // locked until every CR (and CD) is in, as all rounds do.
  bit          stream_set;         // a pattern or random patterns were asked for
  bit          stream_active;      // started by the test
  bit          stream_rand;        // pattern and phase lengths drawn at each on phase
  int unsigned stream_k;
  int unsigned stream_n;
  int unsigned stream_on_cycles;   // 0 keeps the stream on
  int unsigned stream_off_cycles;
  int unsigned stream_held_pct;    // rounds on lines the caches use
  int unsigned stream_dataless_pct;  // MakeInvalid among the rounds on the other lines
  int unsigned stream_max_open;
  bit          stream_phase_on;
  longint      stream_phase_end;
  int unsigned stream_slot;
  bit          stream_gate;        // AC may be raised in the coming cycle
  int unsigned stream_open;
  addr_t       stream_held[$];
  addr_t       stream_free[$];
  longint      stream_rounds;
  longint      stream_rounds_dataless;
  longint      stream_on_total;    // on-phase cycles
  longint      stream_slot_total;  // on-phase cycles open to AC
  longint      stream_ac[NumMasters];  // AC handshakes in on-phase cycles
  longint      stream_starved[NumMasters];  // cycles open to AC with no snoop to offer
  longint      stream_phases;
  longint      cr_worst[NumMasters];
  longint      cr_exempt[NumMasters];
  longint      cr_release[NumMasters];  // CR handshake of the last snoop that met a write
  longint      cr_late;                 // CRs past the bound
  longint      cr_late_queued;          // of which right behind a late or held earlier CR
  longint      cr_last_cycle[NumMasters];
  longint      cr_last_latency[NumMasters];
  logic [3:0]  cr_last_snoop[NumMasters];
  addr_t       cr_last_addr[NumMasters];

  // STATISTICS
  bit          stat_armed[NumMasters];
  longint      stat_first_ar[NumMasters];
  longint      stat_first_r[NumMasters];
  longint      stat_last_r[NumMasters];
  longint      stat_beats[NumMasters];
  snoop_stat_t snoop_stats[NumMasters][$];
  phantom_rec_t phantom_log[$];
  raw_rec_t    raw_log[$];
  int unsigned raw_count = 0;
  err_rec_t    err_log[$];
  err_rec_t    err_acked[$];   // failed coherent reads, at their RACK
  longint      reads_done[NumMasters];
  longint      writes_done[NumMasters];
  longint      snoops_done[NumMasters];

  ace_rsp_t [NumMasters-1:0] rsp_q;
  ace_rsp_t [NumMasters-1:0] rsp_next;
  assign ace_rsp_o = rsp_q;

  // RANDOM NUMBERS
  // A private xorshift generator keeps every run reproducible from +ace_seed alone.
  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0] ^ rng_state[63:32];
  endfunction

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + (rand32() % (high - low + 1));
  endfunction

  function automatic bit chance_pct(int unsigned pct);
    return (rand32() % 100) < pct;
  endfunction

  function automatic bit chance_permille(int unsigned permille);
    return (rand32() % 1000) < permille;
  endfunction

  // MODES
  task automatic set_seed(longint unsigned seed);
    rng_state = seed ^ 64'h9e37_79b9_7f4a_7c15;
    if (rng_state == '0) rng_state = 64'h1;
    repeat (4) void'(rand32());
  endtask

  // Random latencies and backpressure on every channel
  task automatic set_mode_random();
    mode            = MODE_RANDOM;
    rd_lat_min      = 2;
    rd_lat_max      = 40;
    dev_lat_min     = 10;
    dev_lat_max     = 80;
    b_lat_min       = 1;
    b_lat_max       = 14;
    ready_pct       = 70;
    gap_pct         = 25;
    snoop_delay_max = 6;
    apply_b_latency();
  endtask

  // Short fixed latencies, no backpressure
  task automatic set_mode_fast();
    mode            = MODE_FAST;
    rd_lat_min      = 3;
    rd_lat_max      = 3;
    dev_lat_min     = 3;
    dev_lat_max     = 3;
    b_lat_min       = 2;
    b_lat_max       = 2;
    ready_pct       = 100;
    gap_pct         = 0;
    snoop_delay_max = 0;
    apply_b_latency();
  endtask

  // Fixed read latency from the AR handshake to the first R handshake, no backpressure
  task automatic set_mode_fixed(int unsigned latency = 60);
    mode            = MODE_FIXED;
    rd_lat_min      = latency;
    rd_lat_max      = latency;
    dev_lat_min     = latency;
    dev_lat_max     = latency;
    b_lat_min       = 4;
    b_lat_max       = 4;
    ready_pct       = 100;
    gap_pct         = 0;
    snoop_delay_max = 0;
    apply_b_latency();
  endtask

  // A latency set by plusarg or by a test outlives later mode changes
  task automatic set_b_latency(int latency);
    b_lat_fixed = latency;
    apply_b_latency();
  endtask

  function automatic void apply_b_latency();
    if (b_lat_fixed > 0) begin
      b_lat_min = b_lat_fixed;
      b_lat_max = b_lat_fixed;
    end
  endfunction

  task automatic set_device_region(addr_t base, addr_t size);
    dev_base = base;
    dev_size = size;
  endtask

  task automatic set_error_rates(int unsigned r_permille, int unsigned b_permille,
                                 bit spare_make_unique = 1'b0);
    r_err_permille = r_permille;
    b_err_permille = b_permille;
    errors_spare_make_unique = spare_make_unique;
  endtask

  task automatic inject_r_error(int unsigned master, addr_t addr, logic [1:0] resp);
    inject_t entry;
    entry.master = master;
    entry.line   = line_of(addr);
    entry.resp   = resp;
    r_inject.push_back(entry);
  endtask

  // The next coherent read of the line by the master is answered with exactly this RRESP
  // (IsShared, PassDirty, resp), whatever the snoops found
  task automatic force_r_resp(int unsigned master, addr_t addr, logic [3:0] rresp);
    inject_t entry;
    entry.master = master;
    entry.line   = line_of(addr);
    entry.resp   = rresp[1:0];
    r_force.push_back(entry);
    r_force_top.push_back(rresp[3:2]);
  endtask

  task automatic inject_b_error(int unsigned master, addr_t addr, logic [1:0] resp);
    inject_t entry;
    entry.master = master;
    entry.line   = line_of(addr);
    entry.resp   = resp;
    b_inject.push_back(entry);
  endtask

  // Random phantom rounds over the given lines
  task automatic set_phantom(int unsigned permille);
    phantom_permille = permille;
  endtask

  task automatic add_phantom_addr(addr_t addr);
    phantom_addrs.push_back(line_of(addr));
  endtask

  initial begin
    string mode_arg;
    longint unsigned seed;
    b_lat_fixed    = 0;
    cd_hold_cycles = 0;
    wb_snoop_pct   = 0;
    wb_snoop_gap   = 1;
    void'($value$plusargs("ace_b_lat=%d", b_lat_fixed));
    void'($value$plusargs("ace_cd_hold=%d", cd_hold_cycles));
    void'($value$plusargs("ace_wb_snoop=%d", wb_snoop_pct));
    void'($value$plusargs("ace_wb_snoop_gap=%d", wb_snoop_gap));
    cr_bound = 0;
    void'($value$plusargs("ace_cr_bound=%d", cr_bound));
    trace_master = -1;
    trace_from   = 0;
    trace_to     = -1;
    void'($value$plusargs("ace_trace=%d", trace_master));
    void'($value$plusargs("ace_trace_from=%d", trace_from));
    void'($value$plusargs("ace_trace_to=%d", trace_to));
    stream_from_plusargs();
    set_seed(1);
    set_mode_random();
    r_err_permille   = 0;
    b_err_permille   = 0;
    errors_spare_make_unique = 1'b0;
    phantom_permille = 0;
    phantom_max_open = 2;
    dev_base         = '0;
    dev_size         = '0;
    mem_zero_default = 1'b0;
    verbose          = 1'b0;
    w_hold           = 1'b0;
    aw_hold          = '{default: 1'b0};
    cr_hold          = '{default: 1'b0};
    cd_hold          = '{default: 1'b0};
    cd_hold_until    = '{default: 0};
    if ($value$plusargs("ace_seed=%d", seed)) set_seed(seed);
    if ($value$plusargs("ace_mode=%s", mode_arg)) begin
      if (mode_arg == "fast") set_mode_fast();
      else if (mode_arg == "fixed") set_mode_fixed(60);
      else if (mode_arg == "random") set_mode_random();
      else $error("dz_tb_ace_ic: unknown +ace_mode=%s", mode_arg);
    end
    void'($value$plusargs("ace_ready_pct=%d", ready_pct));
    void'($value$plusargs("ace_gap_pct=%d", gap_pct));
    void'($value$plusargs("ace_r_err=%d", r_err_permille));
    void'($value$plusargs("ace_b_err=%d", b_err_permille));
    void'($value$plusargs("ace_phantom=%d", phantom_permille));
    if ($test$plusargs("ace_mem_zero")) mem_zero_default = 1'b1;
    if ($test$plusargs("ace_verbose")) verbose = 1'b1;
  end

  // MEMORY BACKDOOR
  function automatic addr_t line_of(addr_t addr);
    return addr & ~addr_t'(LineBytes - 1);
  endfunction

  // Contents of a byte never written: zero or a pattern of its address
  function automatic logic [7:0] mem_default_byte(addr_t addr);
    logic [63:0] wide;
    if (mem_zero_default) return 8'h00;
    wide = 64'(addr);
    return wide[7:0] ^ wide[15:8] ^ wide[23:16] ^ wide[31:24] ^ wide[39:32] ^ wide[47:40] ^
           8'h5a ^ {wide[3:0], wide[7:4]};
  endfunction

  function automatic line_t mem_read_line(addr_t addr);
    line_t data;
    addr_t base;
    base = line_of(addr);
    if (mem.exists(base)) return mem[base];
    for (int unsigned i = 0; i < line_bytes; i++) begin
      data[i*8+:8] = mem_default_byte(base + addr_t'(i));
    end
    return data;
  endfunction

  function automatic void mem_write_line(addr_t addr, line_t data);
    mem[line_of(addr)] = data;
  endfunction

  function automatic logic [7:0] mem_read_byte(addr_t addr);
    line_t data;
    data = mem_read_line(addr);
    return data[addr[OffsetBits-1:0]*8+:8];
  endfunction

  function automatic void mem_write_byte(addr_t addr, logic [7:0] value);
    line_t data;
    data = mem_read_line(addr);
    data[addr[OffsetBits-1:0]*8+:8] = value;
    mem[line_of(addr)] = data;
  endfunction

  // Little-endian read of up to 8 bytes
  function automatic logic [63:0] mem_read_word(addr_t addr, int unsigned bytes);
    logic [63:0] value;
    value = '0;
    for (int unsigned i = 0; i < bytes && i < 8; i++) begin
      value[i*8+:8] = mem_read_byte(addr + addr_t'(i));
    end
    return value;
  endfunction

  function automatic void mem_write_word(addr_t addr, int unsigned bytes, logic [63:0] value);
    for (int unsigned i = 0; i < bytes && i < 8; i++) begin
      mem_write_byte(addr + addr_t'(i), value[i*8+:8]);
    end
  endfunction

  // Number of bytes that differ from the expected values, reported one line each
  function automatic int unsigned mem_compare(addr_t addr, logic [7:0] expected[$]);
    int unsigned diffs;
    logic [7:0] seen;
    diffs = 0;
    foreach (expected[i]) begin
      seen = mem_read_byte(addr + addr_t'(i));
      if (seen !== expected[i]) begin
        diffs++;
        $display("[ace_ic] memory 0x%0h: expected %02h, seen %02h", addr + addr_t'(i),
                 expected[i], seen);
      end
    end
    return diffs;
  endfunction

  function automatic void mem_clear();
    mem.delete();
  endfunction

  // STATISTICS ACCESS
  // The window opens at the first AR handshake after arming and closes at the last R beat.
  function automatic void stats_arm(int unsigned master);
    stat_armed[master]    = 1'b1;
    stat_first_ar[master] = -1;
    stat_first_r[master]  = -1;
    stat_last_r[master]   = -1;
    stat_beats[master]    = 0;
  endfunction

  function automatic void stats_disarm(int unsigned master);
    stat_armed[master] = 1'b0;
  endfunction

  function automatic longint stats_beats(int unsigned master);
    return stat_beats[master];
  endfunction

  // Cycles after the first AR handshake up to and including the last R beat
  function automatic longint stats_cycles_from_ar(int unsigned master);
    if (stat_first_ar[master] < 0 || stat_last_r[master] < 0) return 0;
    return stat_last_r[master] - stat_first_ar[master];
  endfunction

  // Cycles from the first R beat to the last R beat, both included
  function automatic longint stats_cycles_from_r(int unsigned master);
    if (stat_first_r[master] < 0) return 0;
    return stat_last_r[master] - stat_first_r[master] + 1;
  endfunction

  function automatic int unsigned snoop_stat_count(int unsigned master);
    return snoop_stats[master].size();
  endfunction

  // Cycles from the AC handshake to the CR handshake of one snoop
  function automatic int snoop_stat_latency(int unsigned master, int unsigned index);
    return snoop_stats[master][index].latency;
  endfunction

  function automatic logic [3:0] snoop_stat_type(int unsigned master, int unsigned index);
    return snoop_stats[master][index].snoop;
  endfunction

  function automatic int snoop_stat_max(int unsigned master, bit with_dvm = 1'b0);
    int worst;
    worst = -1;
    foreach (snoop_stats[master][i]) begin
      if (!with_dvm && snoop_stats[master][i].snoop[3:1] == 3'b111) continue;
      if (snoop_stats[master][i].latency > worst) worst = snoop_stats[master][i].latency;
    end
    return worst;
  endfunction

  function automatic void snoop_stat_clear();
    for (int unsigned m = 0; m < NumMasters; m++) snoop_stats[m].delete();
  endfunction

  function automatic int unsigned dvm_syncs_open(int unsigned master);
    return dvm_sync_open[master];
  endfunction

  // Nothing left in flight
  function automatic bit idle();
    bit busy;
    busy = (coh_wait.size() != 0) || (phantom_open != 0) || (stream_open != 0);
    for (int unsigned m = 0; m < NumMasters; m++) begin
      busy |= rd_list[m].size() != 0 || rack_q[m].size() != 0 || wr_list[m].size() != 0;
      busy |= wack_q[m].size() != 0 || ac_q[m].size() != 0 || cr_wait[m].size() != 0;
      busy |= cd_wait[m].size() != 0 || ac_cur[m] != null;
    end
    return !busy;
  endfunction

  // End-of-test checks: every Sync completed, no stray snoop data
  function automatic int unsigned final_check();
    int unsigned problems;
    problems = 0;
    for (int unsigned m = 0; m < NumMasters; m++) begin
      if (dvm_sync_open[m] != 0) begin
        $display("[ace_ic] master %0d: %0d DVM Sync without DVM Complete", m, dvm_sync_open[m]);
        problems++;
      end
      if (cd_buf[m].size() != 0) begin
        $display("[ace_ic] master %0d: %0d CD beats without a DataTransfer response", m,
                 cd_buf[m].size());
        problems++;
      end
    end
    if (cr_late != 0) begin
      $display("[ace_ic] %0d CRs later than %0d cycles after their AC handshake", cr_late,
               cr_bound);
      problems++;
    end
    return problems + error_count;
  endfunction

  // ERRORS
  function automatic void ic_error(string text);
    error_count++;
    $error("[ace_ic] cycle %0d: %s", cycle, text);
  endfunction

  // DECODE
  function automatic read_kind_e decode_read(logic [3:0] snoop, logic [1:0] domain,
                                             logic [1:0] bar);
    bit shareable;
    if (bar != 2'b00) return K_READ_UNSUPPORTED;
    shareable = (domain == dz_pkg::AxDomainInner) || (domain == dz_pkg::AxDomainOuter);
    case (snoop)
      dz_pkg::ArSnoopCleanShared:  return (domain == dz_pkg::AxDomainSystem) ?
                                          K_READ_UNSUPPORTED : K_CLEAN_SHARED;
      dz_pkg::ArSnoopCleanInvalid: return (domain == dz_pkg::AxDomainSystem) ?
                                          K_READ_UNSUPPORTED : K_CLEAN_INVALID;
      dz_pkg::ArSnoopMakeInvalid:  return (domain == dz_pkg::AxDomainSystem) ?
                                          K_READ_UNSUPPORTED : K_MAKE_INVALID;
      dz_pkg::ArSnoopDvmComplete:  return K_DVM_COMPLETE;
      dz_pkg::ArSnoopDvmMessage:   return K_DVM_MESSAGE;
      default: ;
    endcase
    if (!shareable) return (snoop == 4'b0000) ? K_READ_NO_SNOOP : K_READ_UNSUPPORTED;
    case (snoop)
      dz_pkg::ArSnoopReadOnce:           return K_READ_ONCE;
      dz_pkg::ArSnoopReadShared:         return K_READ_SHARED;
      dz_pkg::ArSnoopReadClean:          return K_READ_CLEAN;
      dz_pkg::ArSnoopReadNotSharedDirty: return K_READ_NOT_SHARED_DIRTY;
      dz_pkg::ArSnoopReadUnique:         return K_READ_UNIQUE;
      dz_pkg::ArSnoopCleanUnique:        return K_CLEAN_UNIQUE;
      dz_pkg::ArSnoopMakeUnique:         return K_MAKE_UNIQUE;
      default:                           return K_READ_UNSUPPORTED;
    endcase
  endfunction

  function automatic write_kind_e decode_write(logic [2:0] snoop, logic [1:0] domain,
                                               logic [1:0] bar);
    bit shareable;
    if (bar != 2'b00) return K_WRITE_UNSUPPORTED;
    shareable = (domain == dz_pkg::AxDomainInner) || (domain == dz_pkg::AxDomainOuter);
    case (snoop)
      dz_pkg::AwSnoopWriteBack:  return (domain == dz_pkg::AxDomainSystem) ?
                                        K_WRITE_UNSUPPORTED : K_WRITE_BACK;
      dz_pkg::AwSnoopWriteClean: return (domain == dz_pkg::AxDomainSystem) ?
                                        K_WRITE_UNSUPPORTED : K_WRITE_CLEAN;
      dz_pkg::AwSnoopEvict:      return shareable ? K_EVICT : K_WRITE_UNSUPPORTED;
      3'b000:                    return shareable ? K_WRITE_UNSUPPORTED : K_WRITE_NO_SNOOP;
      default:                   return K_WRITE_UNSUPPORTED;
    endcase
  endfunction

  // ACE snoop sent for each coherent read
  function automatic logic [3:0] snoop_for(read_kind_e kind);
    case (kind)
      K_READ_ONCE:             return dz_pkg::AcSnoopReadOnce;
      K_READ_CLEAN:            return dz_pkg::AcSnoopReadClean;
      K_READ_NOT_SHARED_DIRTY: return dz_pkg::AcSnoopReadNotSharedDirty;
      K_READ_SHARED:           return dz_pkg::AcSnoopReadShared;
      K_READ_UNIQUE:           return dz_pkg::AcSnoopReadUnique;
      K_CLEAN_UNIQUE:          return dz_pkg::AcSnoopCleanInvalid;
      K_MAKE_UNIQUE:           return dz_pkg::AcSnoopMakeInvalid;
      K_CLEAN_SHARED:          return dz_pkg::AcSnoopCleanShared;
      K_CLEAN_INVALID:         return dz_pkg::AcSnoopCleanInvalid;
      default:                 return dz_pkg::AcSnoopMakeInvalid;
    endcase
  endfunction

  function automatic bit kind_has_data(read_kind_e kind);
    return kind inside {K_READ_NO_SNOOP, K_READ_ONCE, K_READ_CLEAN, K_READ_NOT_SHARED_DIRTY,
                        K_READ_SHARED, K_READ_UNIQUE};
  endfunction

  function automatic bit is_device(addr_t addr);
    return (dev_size != '0) && (addr >= dev_base) && (addr - dev_base < dev_size);
  endfunction

  // Byte address of one beat of a burst
  function automatic addr_t beat_addr(addr_t start, int unsigned size, logic [1:0] burst,
                                      int unsigned len, int unsigned beat);
    addr_t aligned;
    addr_t bytes;
    addr_t wrap_bytes;
    addr_t next;
    bytes   = addr_t'(1) << size;
    aligned = start & ~(bytes - 1);
    if (burst == 2'b00 || beat == 0) return start;
    next = aligned + addr_t'(beat) * bytes;
    if (burst == 2'b10) begin
      wrap_bytes = bytes * addr_t'(len + 1);
      next = (start & ~(wrap_bytes - 1)) | (next & (wrap_bytes - 1));
    end
    return next;
  endfunction

  // Read data of one beat, taking bytes of line from source and the rest from memory
  function automatic data_t read_beat(addr_t start, int unsigned size, logic [1:0] burst,
                                      int unsigned len, int unsigned beat, bit use_line,
                                      addr_t line, line_t source);
    data_t data;
    addr_t first;
    addr_t stop;
    addr_t bytes;
    data  = '0;
    first = beat_addr(start, size, burst, len, beat);
    bytes = addr_t'(1) << size;
    stop  = (first & ~(bytes - 1)) + bytes;
    for (addr_t byte_addr = first; byte_addr < stop; byte_addr++) begin
      if (use_line && line_of(byte_addr) == line) begin
        data[byte_addr[BusSize-1:0]*8+:8] = source[byte_addr[OffsetBits-1:0]*8+:8];
      end else begin
        data[byte_addr[BusSize-1:0]*8+:8] = mem_read_byte(byte_addr);
      end
    end
    return data;
  endfunction

  // EXCLUSIVE MONITOR
  function automatic longint excl_key(int unsigned master, id_t id);
    return longint'(master) * (longint'(1) << IdBits) + longint'(id);
  endfunction

  // A write that overlaps a monitored range clears it
  function automatic void excl_clear_range(addr_t addr, int unsigned bytes);
    longint keys[$];
    foreach (excl_addr[key]) keys.push_back(key);
    foreach (keys[i]) begin
      if (excl_addr[keys[i]] < addr + addr_t'(bytes) &&
          addr < excl_addr[keys[i]] + addr_t'(excl_bytes[keys[i]])) begin
        excl_addr.delete(keys[i]);
        excl_bytes.delete(keys[i]);
      end
    end
  endfunction

  // READ PATH
  function automatic void accept_read(int unsigned master, ace_req_t req);
    read_txn txn;
    txn          = new();
    txn.master   = master;
    txn.id       = req.ar.id;
    txn.addr     = req.ar.addr;
    txn.len      = req.ar.len;
    txn.size     = req.ar.size;
    txn.burst    = req.ar.burst;
    txn.lock     = req.ar.lock;
    txn.kind     = decode_read(req.ar.snoop, req.ar.domain, req.ar.bar);
    txn.ar_cycle = cycle;
    txn.line     = line_of(req.ar.addr);
    txn.cr_or    = '0;
    txn.rresp    = '0;
    txn.coherent = !(txn.kind inside {K_READ_NO_SNOOP, K_DVM_COMPLETE, K_DVM_MESSAGE,
                                      K_READ_UNSUPPORTED});
    rd_list[master].push_back(txn);
    if (stat_armed[master] && stat_first_ar[master] < 0) stat_first_ar[master] = cycle;
    case (txn.kind)
      K_READ_UNSUPPORTED: begin
        ic_error($sformatf("master %0d: unsupported read ARSNOOP %b domain %b bar %b", master,
                           req.ar.snoop, req.ar.domain, req.ar.bar));
        finish_plain_read(txn, 2'b10);
      end
      K_DVM_MESSAGE: begin
        ic_error($sformatf("master %0d: DVM Message on AR is not expected from a cache",
                           master));
        finish_plain_read(txn, 2'b00);
      end
      K_DVM_COMPLETE: begin
        if (dvm_sync_open[master] == 0) begin
          ic_error($sformatf("master %0d: DVM Complete without an open DVM Sync", master));
        end else begin
          dvm_sync_open[master]--;
        end
        finish_plain_read(txn, 2'b00);
      end
      K_READ_NO_SNOOP: begin
        finish_plain_read(txn, 2'b00);
      end
      default: begin
        coh_wait.push_back(txn);
      end
    endcase
  endfunction

  function automatic int unsigned read_latency(addr_t addr);
    if (is_device(addr)) return rand_range(dev_lat_min, dev_lat_max);
    return rand_range(rd_lat_min, rd_lat_max);
  endfunction

  // Injected error for this read, or OKAY. With random_ok clear the random draw is still made,
  // so the error stream of a seed stays the same, but its error is not given.
  function automatic logic [1:0] take_r_error(int unsigned master, addr_t line,
                                              bit random_ok = 1'b1);
    foreach (r_inject[i]) begin
      if (r_inject[i].master == master && r_inject[i].line == line) begin
        logic [1:0] resp;
        resp = r_inject[i].resp;
        r_inject.delete(i);
        return resp;
      end
    end
    if (r_err_permille != 0 && chance_permille(r_err_permille)) begin
      logic [1:0] resp;
      resp = chance_pct(50) ? dz_pkg::RespSlvErr : dz_pkg::RespDecErr;
      return random_ok ? resp : dz_pkg::RespOkay;
    end
    return dz_pkg::RespOkay;
  endfunction

  function automatic void log_error(int unsigned master, bit write, addr_t addr, logic [1:0] resp);
    err_rec_t rec;
    rec.master = master;
    rec.write  = write;
    rec.addr   = addr;
    rec.resp   = resp;
    rec.cycle  = cycle;
    err_log.push_back(rec);
  endfunction

  // ReadNoSnoop, DVM Complete and refused reads: data from memory now
  function automatic void finish_plain_read(read_txn txn, logic [1:0] forced);
    logic [1:0] resp;
    int unsigned beats;
    resp = forced;
    if (txn.kind == K_READ_NO_SNOOP) begin
      resp = take_r_error(txn.master, txn.line);
      if (resp == dz_pkg::RespOkay && txn.lock) begin
        excl_addr[excl_key(txn.master, txn.id)]  = txn.addr;
        excl_bytes[excl_key(txn.master, txn.id)] = (1 << txn.size) * (txn.len + 1);
        resp = dz_pkg::RespExOkay;
      end
      if (resp[1]) log_error(txn.master, 1'b0, txn.addr, resp);
    end
    beats = (txn.kind == K_READ_NO_SNOOP) ? txn.len + 1 : 1;
    for (int unsigned i = 0; i < beats; i++) begin
      if (txn.kind == K_READ_NO_SNOOP && !resp[1]) begin
        txn.beat_data.push_back(read_beat(txn.addr, txn.size, txn.burst, txn.len, i, 1'b0,
                                          '0, '0));
      end else begin
        txn.beat_data.push_back('0);
      end
    end
    txn.rresp       = {2'b00, resp};
    txn.ready_cycle = txn.ar_cycle + longint'(read_latency(txn.addr)) - 1;
    txn.resolved    = 1'b1;
  endfunction

  // Start coherent rounds whose line is free, oldest first per line
  function automatic void start_coherent();
    addr_t blocked[$];
    int unsigned index;
    index = 0;
    while (index < coh_wait.size()) begin
      read_txn txn;
      bit held;
      txn  = coh_wait[index];
      held = line_lock.exists(txn.line);
      foreach (blocked[i]) held |= blocked[i] == txn.line;
      if (held) begin
        blocked.push_back(txn.line);
        index++;
        continue;
      end
      coh_wait.delete(index);
      line_lock[txn.line] = 1'b1;
      round_open[txn.line] = txn;
      txn.locked = 1'b1;
      for (int unsigned m = 0; m < NumMasters; m++) begin
        snoop_txn snp;
        if (m == txn.master) continue;
        snp            = new();
        snp.parent     = txn;
        snp.master     = m;
        snp.addr       = txn.line;
        snp.snoop      = (txn.master == Phantom) ? txn.phantom_snoop : snoop_for(txn.kind);
        snp.send_cycle = txn.stream ? cycle :
                         cycle + longint'(rand_range(0, snoop_delay_max)) +
                         longint'(txn.snoop_delay);
        ac_q[m].push_back(snp);
        txn.snoops_open++;
      end
      if (txn.snoops_open == 0) resolve(txn);
    end
  endfunction

  // One snoop answered in full (CR and, with DataTransfer, the whole line on CD)
  function automatic void snoop_done(snoop_txn snp, line_t data);
    read_txn txn;
    txn = snp.parent;
    if (txn == null) begin
      raw_rec_t rec;
      rec.id     = snp.raw_id;
      rec.master = snp.master;
      rec.line   = snp.addr;
      rec.snoop  = snp.snoop;
      rec.cr     = snp.cr;
      rec.data   = snp.cr[dz_pkg::CrDataTransfer] ? data : '0;
      raw_log.push_back(rec);
      return;
    end
    txn.cr_or |= snp.cr;
    if (snp.cr[dz_pkg::CrError]) txn.cr_error = 1'b1;
    if (snp.cr[dz_pkg::CrPassDirty]) begin
      txn.pass_dirty_count++;
      txn.dirty_master = snp.master;
      if (txn.pass_dirty_count > 1) begin
        ic_error($sformatf("line 0x%0h: PassDirty from more than one snooped master", txn.line));
      end
    end
    if (snp.cr[dz_pkg::CrDataTransfer]) begin
      // Dirty data wins over clean data from another snooped master
      if (!txn.have_data || (snp.cr[dz_pkg::CrPassDirty] && !txn.data_dirty)) begin
        txn.snoop_data = data;
        txn.data_dirty = snp.cr[dz_pkg::CrPassDirty];
      end
      txn.have_data = 1'b1;
    end
    txn.snoops_open--;
    if (txn.snoops_open == 0) resolve(txn);
  endfunction

  // Every snoop of a round is in: set RRESP, pick the data, write back what nobody takes
  function automatic void resolve(read_txn txn);
    bit is_shared;
    bit pass_dirty;
    bit dirty;
    bit requester_takes_dirty;
    logic [1:0] resp;
    line_t data;
    bit superseded;

    // A snooped master that passed dirty data and kept the line (CleanShared) can write the
    // line again before the round ends. That write is newer, so the snoop data must not land
    // in memory after it.
    round_open.delete(txn.line);
    superseded = (txn.pass_dirty_count != 0) && txn.wrote_line[txn.dirty_master];
    is_shared = txn.cr_or[dz_pkg::CrIsShared];
    dirty     = txn.pass_dirty_count != 0;
    case (txn.kind)
      K_READ_SHARED: begin
        requester_takes_dirty = 1'b1;
      end
      K_READ_NOT_SHARED_DIRTY: begin
        requester_takes_dirty = !is_shared;
      end
      K_READ_UNIQUE: begin
        requester_takes_dirty = 1'b1;
        is_shared = 1'b0;
      end
      K_READ_CLEAN, K_CLEAN_SHARED: begin
        requester_takes_dirty = 1'b0;
      end
      default: begin
        requester_takes_dirty = 1'b0;
        is_shared = 1'b0;
      end
    endcase

    // Stream rounds keep nothing either, and leave no record
    if (txn.master == Phantom && txn.stream) begin
      if (dirty && !txn.cr_error && !superseded) mem[txn.line] = txn.snoop_data;
      line_lock.delete(txn.line);
      stream_open--;
      return;
    end

    // Phantom rounds keep nothing and hand dirty data to memory
    if (txn.master == Phantom) begin
      phantom_rec_t rec;
      rec.line       = txn.line;
      rec.snoop      = txn.phantom_snoop;
      rec.took_dirty = dirty;
      rec.error      = txn.cr_error;
      rec.cycle      = cycle;
      rec.has_data   = txn.have_data;
      rec.data       = txn.have_data ? txn.snoop_data : '0;
      phantom_log.push_back(rec);
      if (dirty && !txn.cr_error && !superseded) mem[txn.line] = txn.snoop_data;
      if (txn.phantom_has_write) mem[txn.line] = txn.phantom_write;
      if (verbose) begin
        $display("[ace_ic] %0d: phantom %b line 0x%0h dirty %0b error %0b", cycle,
                 txn.phantom_snoop, txn.line, dirty, txn.cr_error);
      end
      line_lock.delete(txn.line);
      phantom_open--;
      return;
    end

    // A MakeUnique round has discarded every other copy with MakeInvalid, dirty ones too, so
    // failing it now would lose their data. An interconnect decides decode and slave errors
    // before it snoops, so the L1 and L2 runs with random errors spare MakeUnique here.
    data = (txn.have_data) ? txn.snoop_data : mem_read_line(txn.line);
    resp = take_r_error(txn.master, txn.line,
                        !(errors_spare_make_unique && txn.kind == K_MAKE_UNIQUE));

    // A snoop answered with Error fails the transaction. A read passes the data on, dirty or
    // not, so the requester holds a poisoned dirty line. A dataless one leaves the requester
    // as it was, and a poisoned line that its snoop took is dropped below. MakeUnique is the
    // exception: its MakeInvalid snoops have discarded every other copy.
    if (txn.cr_error && txn.kind != K_MAKE_UNIQUE && txn.have_data && kind_has_data(txn.kind))
    begin
      resp = dz_pkg::RespSlvErr;
    end else if (txn.cr_error && txn.kind != K_MAKE_UNIQUE) begin
      resp = dz_pkg::RespSlvErr;
      requester_takes_dirty = 1'b0;
      is_shared = 1'b0;
    end else if (resp != dz_pkg::RespOkay) begin
      requester_takes_dirty = 1'b0;
      is_shared = 1'b0;
    end
    pass_dirty = dirty && requester_takes_dirty;
    foreach (r_force[i]) begin
      if (r_force[i].master == txn.master && r_force[i].line == txn.line) begin
        resp       = r_force[i].resp;
        is_shared  = r_force_top[i][1];
        pass_dirty = r_force_top[i][0];
        r_force.delete(i);
        r_force_top.delete(i);
        break;
      end
    end

    // Dirty data that the requester does not take goes to memory, unless poisoned
    if (dirty && !pass_dirty) begin
      if (txn.cr_error) begin
        log_error(txn.master, 1'b0, txn.line, dz_pkg::RespSlvErr);
      end else if (!superseded) begin
        mem[txn.line] = txn.snoop_data;
      end
    end
    if (resp[1]) log_error(txn.master, 1'b0, txn.addr, resp);

    txn.rresp = {is_shared, pass_dirty, resp};
    if (kind_has_data(txn.kind)) begin
      for (int unsigned i = 0; i <= txn.len; i++) begin
        txn.beat_data.push_back(resp[1] ? data_t'('0) :
                                read_beat(txn.addr, txn.size, txn.burst, txn.len, i, 1'b1,
                                          txn.line, data));
      end
    end else begin
      txn.beat_data.push_back('0);
    end
    txn.ready_cycle = txn.ar_cycle + longint'(read_latency(txn.addr)) - 1;
    if (txn.ready_cycle < cycle) txn.ready_cycle = cycle;
    txn.resolved = 1'b1;
    if (verbose) begin
      $display("[ace_ic] %0d: master %0d read kind %0d line 0x%0h rresp %b", cycle, txn.master,
               txn.kind, txn.line, txn.rresp);
    end
  endfunction

  // Phantom snoop round on one line, from a master that is not modelled
  task automatic phantom_snoop(addr_t addr, logic [3:0] snoop);
    read_txn txn;
    txn               = new();
    txn.master        = Phantom;
    txn.addr          = line_of(addr);
    txn.line          = line_of(addr);
    txn.kind          = K_READ_UNIQUE;
    txn.phantom_snoop = snoop;
    txn.coherent      = 1'b1;
    txn.ar_cycle      = cycle;
    phantom_open++;
    coh_wait.push_back(txn);
  endtask

  // Phantom MakeInvalid followed by a full-line write of data
  task automatic phantom_make_invalid(addr_t addr, line_t data);
    read_txn txn;
    txn                   = new();
    txn.master            = Phantom;
    txn.addr              = line_of(addr);
    txn.line              = line_of(addr);
    txn.kind              = K_MAKE_INVALID;
    txn.phantom_snoop     = dz_pkg::AcSnoopMakeInvalid;
    txn.phantom_write     = data;
    txn.phantom_has_write = 1'b1;
    txn.coherent          = 1'b1;
    txn.ar_cycle          = cycle;
    phantom_open++;
    coh_wait.push_back(txn);
  endtask

  // One snoop to one master outside any transaction round. Tests use it to keep several
  // snoops of one line queued at a cache, which the rounds never do. Its answer goes to
  // raw_log under the index of raw_count at the call, and dirty data passed with it is lost.
  task automatic raw_snoop(int unsigned master, addr_t addr, logic [3:0] snoop);
    snoop_txn snp;
    snp            = new();
    snp.master     = master;
    snp.addr       = line_of(addr);
    snp.snoop      = snoop;
    snp.send_cycle = cycle;
    snp.raw_id     = raw_count;
    raw_count++;
    ac_q[master].push_back(snp);
  endtask

  function automatic void random_phantom();
    logic [3:0] kinds[7];
    read_txn txn;
    if (phantom_permille == 0 || phantom_addrs.size() == 0) return;
    if (phantom_open >= phantom_max_open || !chance_permille(phantom_permille)) return;
    kinds = '{dz_pkg::AcSnoopReadUnique, dz_pkg::AcSnoopReadShared, dz_pkg::AcSnoopCleanShared,
              dz_pkg::AcSnoopCleanInvalid, dz_pkg::AcSnoopReadOnce, dz_pkg::AcSnoopReadClean,
              dz_pkg::AcSnoopReadNotSharedDirty};
    txn               = new();
    txn.master        = Phantom;
    txn.line          = phantom_addrs[rand32() % phantom_addrs.size()];
    txn.addr          = txn.line;
    txn.kind          = K_READ_UNIQUE;
    txn.phantom_snoop = kinds[rand32() % phantom_kinds];
    txn.coherent      = 1'b1;
    txn.ar_cycle      = cycle;
    phantom_open++;
    coh_wait.push_back(txn);
  endfunction

  // SNOOP STREAM
  // +snoop_stream=K/N offers AC in K of every N cycles (N up to 8), +snoop_stream_on=C and
  // +snoop_stream_off=C alternate on and off phases (on for good without them), and
  // +snoop_stream_rand draws the pattern and both lengths at every on phase.
  // +snoop_stream_held=P puts P% of the rounds on the lines the caches use (50 by default), and
  // +snoop_stream_dataless=P makes P% of the others MakeInvalid (25 by default).
  function automatic void stream_from_plusargs();
    string pattern;
    stream_set        = 1'b0;
    stream_active     = 1'b0;
    stream_gate       = 1'b0;
    stream_k          = 1;
    stream_n          = 1;
    stream_on_cycles  = 0;
    stream_off_cycles = 0;
    stream_held_pct   = 50;
    stream_dataless_pct = 25;
    stream_max_open   = 24;
    stream_rand       = $test$plusargs("snoop_stream_rand");
    if ($value$plusargs("snoop_stream=%s", pattern)) begin
      if ($sscanf(pattern, "%d/%d", stream_k, stream_n) != 2 || stream_n < 1 || stream_n > 8 ||
          stream_k < 1 || stream_k > stream_n) begin
        $fatal(1, "dz_tb_ace_ic: +snoop_stream=%s is not K/N with 1 <= K <= N <= 8", pattern);
      end
      stream_set = 1'b1;
    end
    if (stream_rand) stream_set = 1'b1;
    void'($value$plusargs("snoop_stream_on=%d", stream_on_cycles));
    void'($value$plusargs("snoop_stream_off=%d", stream_off_cycles));
    void'($value$plusargs("snoop_stream_held=%d", stream_held_pct));
    void'($value$plusargs("snoop_stream_dataless=%d", stream_dataless_pct));
  endfunction

  // Lines for the stream: held ones are those the caches use, the others no cache touches
  function automatic void add_stream_addr(addr_t addr, bit held);
    if (held) stream_held.push_back(line_of(addr));
    else stream_free.push_back(line_of(addr));
  endfunction

  task automatic stream_start();
    if (!stream_set || stream_held.size() + stream_free.size() == 0) return;
    stream_active = 1'b1;
    stream_phase_begin(1'b1);
  endtask

  task automatic stream_stop();
    stream_active = 1'b0;
    stream_gate   = 1'b0;
  endtask

  function automatic void stream_phase_begin(bit on);
    int unsigned length;
    stream_phase_on = on;
    if (on) begin
      stream_phases++;
      stream_slot = 0;
      if (stream_rand) begin
        // mostly patterns with at most one free cycle in N, which starve the cache's own work
        stream_n = rand_range(1, 8);
        stream_k = chance_pct(75) ? rand_range((stream_n > 1) ? stream_n - 1 : 1, stream_n) :
                                    rand_range(1, stream_n);
      end
      length = stream_rand ? rand_range(300, 4000) : stream_on_cycles;
    end else begin
      length = stream_rand ? rand_range(50, 1500) : stream_off_cycles;
    end
    stream_phase_end = (length == 0) ? -1 : cycle + longint'(length);
    $display("[ace_ic] %0d: snoop stream %s, %0d of %0d cycles, for %0d cycles", cycle,
             on ? "on" : "off", stream_k, stream_n, length);
  endfunction

  function automatic bit line_busy(addr_t line);
    if (line_lock.exists(line)) return 1'b1;
    foreach (coh_wait[i]) begin
      if (coh_wait[i].line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // One round of the stream on a line that no round or read holds
  function automatic bit stream_round();
    logic [3:0] kinds[7];
    read_txn txn;
    addr_t line;
    bit held;
    bit found;
    kinds = '{dz_pkg::AcSnoopReadUnique, dz_pkg::AcSnoopReadShared, dz_pkg::AcSnoopCleanShared,
              dz_pkg::AcSnoopCleanInvalid, dz_pkg::AcSnoopReadOnce, dz_pkg::AcSnoopReadClean,
              dz_pkg::AcSnoopReadNotSharedDirty};
    found = 1'b0;
    for (int tries = 0; tries < 4 && !found; tries++) begin
      held = stream_free.size() == 0 || (stream_held.size() != 0 && chance_pct(stream_held_pct));
      line = held ? stream_held[rand32() % stream_held.size()] :
                    stream_free[rand32() % stream_free.size()];
      found = !line_busy(line);
    end
    if (!found) return 1'b0;
    txn          = new();
    txn.master   = Phantom;
    txn.line     = line;
    txn.addr     = line;
    txn.kind     = K_READ_UNIQUE;
    txn.coherent = 1'b1;
    txn.ar_cycle = cycle;
    txn.stream   = 1'b1;
    // MakeInvalid discards dirty data, so it goes only to lines no cache holds
    if (!held && chance_pct(stream_dataless_pct)) begin
      txn.phantom_snoop = dz_pkg::AcSnoopMakeInvalid;
      stream_rounds_dataless++;
    end else begin
      txn.phantom_snoop = kinds[rand32() % 7];
    end
    stream_open++;
    stream_rounds++;
    coh_wait.push_back(txn);
    return 1'b1;
  endfunction

  // Phase, AC slot of the coming cycle, and enough rounds to keep two snoops queued per master
  function automatic void stream_step();
    if (!stream_active) begin
      stream_gate = 1'b0;
      return;
    end
    if (stream_phase_end >= 0 && cycle >= stream_phase_end) begin
      stream_phase_begin(!stream_phase_on || (stream_off_cycles == 0 && !stream_rand));
    end
    if (!stream_phase_on) begin
      stream_gate = 1'b0;
      return;
    end
    stream_on_total++;
    stream_gate = stream_slot < stream_k;
    if (stream_gate) stream_slot_total++;
    stream_slot = (stream_slot + 1) % stream_n;
    for (int k = 0; k < 2; k++) begin
      int unsigned backlog;
      backlog = ac_q[0].size();
      for (int unsigned m = 1; m < NumMasters; m++) begin
        if (ac_q[m].size() < backlog) backlog = ac_q[m].size();
      end
      if (backlog >= 2 || stream_open >= stream_max_open) break;
      if (!stream_round()) break;
    end
  endfunction

  function automatic void stream_report();
    if (stream_set) begin
      $display("SNOOP STREAM %0d rounds (%0d MakeInvalid), %0d on phases, %0d on cycles, %0d of them open to AC",
               stream_rounds, stream_rounds_dataless, stream_phases, stream_on_total,
               stream_slot_total);
      for (int unsigned m = 0; m < NumMasters; m++) begin
        $display("SNOOP STREAM master %0d: %0d AC handshakes in on cycles (%0.3f a cycle), %0d cycles open to AC with no snoop ready",
                 m, stream_ac[m], (stream_on_total == 0) ? 0.0 :
                 real'(stream_ac[m]) / real'(stream_on_total), stream_starved[m]);
      end
    end
    if (cr_bound != 0) begin
      $display("CR BOUND %0d CRs past %0d cycles, %0d of them within a CD of the CR before them",
               cr_late, cr_bound, cr_late_queued);
      for (int unsigned m = 0; m < NumMasters; m++) begin
        $display("CR BOUND master %0d: worst %0d cycles after the AC handshake, bound %0d, %0d snoops met a write of their line",
                 m, cr_worst[m], cr_bound, cr_exempt[m]);
      end
    end
  endfunction

  // CR LATENCY
  // The bound of the specification assumes W taken without wait, so with +ace_cr_bound the
  // interconnect takes W, CR and CD in every cycle. A snoop whose line gets an AW handshake
  // between its AC and its CR waits for that write (the 16-cycle rule, or an AW that waited
  // for AWREADY), so it is not checked, and the snoops behind it are timed from its CR. A late
  // CR is an error at the end of the run, so the run goes on to show what else goes wrong, and
  // it is reported with the CR before it, which tells a snoop that waited in CR order behind a
  // long-held one.
  function automatic void check_cr_latency(int unsigned m, snoop_txn snp);
    longint from;
    longint latency;
    longint own;
    own = cycle - snp.ac_cycle;
    if (snp.write_met) begin
      cr_exempt[m]++;
      cr_release[m] = cycle;
    end else begin
      from = (cr_release[m] > snp.ac_cycle) ? cr_release[m] : snp.ac_cycle;
      latency = cycle - from;
      if (latency > cr_worst[m]) cr_worst[m] = latency;
      if (latency > longint'(cr_bound)) begin
        bit queued;
        queued = cr_last_cycle[m] > snp.ac_cycle && cycle - cr_last_cycle[m] <= longint'(Beats) + 1;
        cr_late++;
        if (queued) cr_late_queued++;
        if (cr_late <= 10) begin
          $display("[ace_ic] cycle %0d: master %0d: CR of snoop %b line 0x%0h %0d cycles after its AC handshake in cycle %0d, bound %0d; the CR before it, of snoop %b line 0x%0h, came in cycle %0d, %0d cycles after its AC",
                   cycle, m, snp.snoop, snp.addr, latency, snp.ac_cycle, cr_bound,
                   cr_last_snoop[m], cr_last_addr[m], cr_last_cycle[m], cr_last_latency[m]);
        end
      end
    end
    cr_last_cycle[m]   = cycle;
    cr_last_latency[m] = own;
    cr_last_snoop[m]   = snp.snoop;
    cr_last_addr[m]    = snp.addr;
  endfunction

  // DVM
  // One- or two-part DVM Message to one master, or to every master when master is NumMasters
  task automatic dvm_message(int unsigned master, addr_t first, addr_t second);
    for (int unsigned m = 0; m < NumMasters; m++) begin
      snoop_txn part;
      if (master != NumMasters && m != master) continue;
      part            = new();
      part.master     = m;
      part.addr       = first;
      part.snoop      = dz_pkg::AcSnoopDvmMessage;
      part.dvm        = 1'b1;
      part.dvm_sync   = first[14:12] == 3'b100;
      part.send_cycle = cycle;
      ac_q[m].push_back(part);
      if (first[0]) begin
        part            = new();
        part.master     = m;
        part.addr       = second;
        part.snoop      = dz_pkg::AcSnoopDvmMessage;
        part.dvm        = 1'b1;
        part.send_cycle = cycle;
        ac_q[m].push_back(part);
      end
    end
  endtask

  task automatic dvm_sync(int unsigned master);
    addr_t first;
    first        = '0;
    first[14:12] = 3'b100;
    dvm_message(master, first, '0);
  endtask

  // WRITE PATH
  function automatic void accept_write(int unsigned master, ace_req_t req);
    write_txn txn;
    txn            = new();
    txn.master     = master;
    txn.id         = req.aw.id;
    txn.addr       = req.aw.addr;
    txn.len        = req.aw.len;
    txn.size       = req.aw.size;
    txn.burst      = req.aw.burst;
    txn.lock       = req.aw.lock;
    txn.kind       = decode_write(req.aw.snoop, req.aw.domain, req.aw.bar);
    txn.aw_cycle   = cycle;
    txn.needs_data = txn.kind != K_EVICT;
    if (txn.kind == K_WRITE_UNSUPPORTED) begin
      ic_error($sformatf("master %0d: unsupported write AWSNOOP %b domain %b bar %b", master,
                         req.aw.snoop, req.aw.domain, req.aw.bar));
    end
    wr_list[master].push_back(txn);
    if (txn.kind inside {K_WRITE_BACK, K_WRITE_CLEAN, K_EVICT}) begin
      foreach (cr_wait[master][i]) begin
        if (!cr_wait[master][i].dvm && cr_wait[master][i].addr == line_of(txn.addr)) begin
          cr_wait[master][i].write_met = 1'b1;
        end
      end
    end
    if (!txn.needs_data) complete_write(txn);
    if (txn.kind == K_WRITE_BACK && wb_snoop_pct != 0 && chance_pct(wb_snoop_pct)) begin
      wb_snoop(line_of(txn.addr));
    end
  endfunction

  // ReadShared round on the line of a WriteBack just taken, its AC offered wb_snoop_gap cycles
  // after the AW handshake. It is started in this cycle's start_coherent when the line is free.
  function automatic void wb_snoop(addr_t line);
    read_txn snoop_round;
    snoop_round               = new();
    snoop_round.master        = Phantom;
    snoop_round.addr          = line;
    snoop_round.line          = line;
    snoop_round.kind          = K_READ_UNIQUE;
    snoop_round.phantom_snoop = dz_pkg::AcSnoopReadShared;
    snoop_round.coherent      = 1'b1;
    snoop_round.ar_cycle      = cycle;
    snoop_round.snoop_delay   = (wb_snoop_gap > 0) ? wb_snoop_gap - 1 : 0;
    phantom_open++;
    coh_wait.push_back(snoop_round);
  endfunction

  // W beats go to the oldest write that still needs data
  function automatic void collect_w(int unsigned master);
    foreach (wr_list[master][i]) begin
      write_txn txn;
      txn = wr_list[master][i];
      if (!txn.needs_data || txn.done) continue;
      while (w_buf[master].size() != 0 && txn.data.size() <= txn.len) begin
        w_beat beat;
        beat = w_buf[master].pop_front();
        txn.data.push_back(beat.data);
        txn.strb.push_back(beat.strb);
        if (beat.last != (txn.data.size() == txn.len + 1)) begin
          ic_error($sformatf("master %0d: WLAST %0b on beat %0d of a %0d-beat write", master,
                             beat.last, txn.data.size() - 1, txn.len + 1));
        end
      end
      if (txn.data.size() == txn.len + 1) complete_write(txn);
      else return;
    end
  endfunction

  function automatic logic [1:0] take_b_error(int unsigned master, addr_t line);
    foreach (b_inject[i]) begin
      if (b_inject[i].master == master && b_inject[i].line == line) begin
        logic [1:0] resp;
        resp = b_inject[i].resp;
        b_inject.delete(i);
        return resp;
      end
    end
    if (b_err_permille != 0 && chance_permille(b_err_permille)) begin
      return chance_pct(50) ? dz_pkg::RespSlvErr : dz_pkg::RespDecErr;
    end
    return dz_pkg::RespOkay;
  endfunction

  // All data in: update memory at once and time the B
  function automatic void complete_write(write_txn txn);
    logic [1:0] resp;
    bit perform;
    txn.done       = 1'b1;
    txn.done_cycle = cycle;
    resp           = take_b_error(txn.master, line_of(txn.addr));
    perform        = txn.kind inside {K_WRITE_NO_SNOOP, K_WRITE_BACK, K_WRITE_CLEAN};
    if (txn.kind == K_WRITE_NO_SNOOP && txn.lock) begin
      longint key;
      key = excl_key(txn.master, txn.id);
      if (excl_addr.exists(key) && excl_addr[key] == txn.addr &&
          excl_bytes[key] == (1 << txn.size) * (txn.len + 1)) begin
        if (resp == dz_pkg::RespOkay) resp = dz_pkg::RespExOkay;
      end else begin
        perform = 1'b0;
      end
      excl_addr.delete(key);
      excl_bytes.delete(key);
    end
    // A write that returns an error is still performed, so memory keeps the newest data
    if (perform && txn.kind != K_WRITE_UNSUPPORTED) begin
      for (int unsigned i = 0; i <= txn.len; i++) begin
        addr_t base;
        base = beat_addr(txn.addr, txn.size, txn.burst, txn.len, i) & ~addr_t'(BusBytes - 1);
        for (int unsigned lane = 0; lane < BusBytes; lane++) begin
          if (txn.strb[i][lane]) mem_write_byte(base + addr_t'(lane), txn.data[i][lane*8+:8]);
        end
      end
      excl_clear_range(txn.addr & ~addr_t'((1 << txn.size) - 1), (1 << txn.size) * (txn.len + 1));
    end
    if (perform && txn.kind inside {K_WRITE_BACK, K_WRITE_CLEAN} &&
        round_open.exists(line_of(txn.addr))) begin
      round_open[line_of(txn.addr)].wrote_line[txn.master] = 1'b1;
    end
    if (resp[1]) log_error(txn.master, 1'b1, txn.addr, resp);
    txn.bresp       = resp;
    txn.ready_cycle = cycle + longint'(rand_range(b_lat_min, b_lat_max)) - 1;
    if (verbose) begin
      $display("[ace_ic] %0d: master %0d write kind %0d addr 0x%0h bresp %b", cycle, txn.master,
               txn.kind, txn.addr, resp);
    end
  endfunction

  // CHANNEL OUTPUTS
  function automatic bit older_same_id_read(int unsigned master, int unsigned index);
    for (int unsigned i = 0; i < index; i++) begin
      if (rd_list[master][i].id == rd_list[master][index].id) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit older_same_id_write(int unsigned master, int unsigned index);
    for (int unsigned i = 0; i < index; i++) begin
      if (wr_list[master][i].id == wr_list[master][index].id) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ACE orders a snoop before the requester's own transaction of the line when it reaches the
  // master first, so the R of a coherent read waits for the CR of every snoop of its line sent
  // to that master (only raw snoops can be in flight here, rounds are serialized per line)
  function automatic bit snoop_of_line_open(int unsigned master, addr_t line);
    if (ac_cur[master] != null && !ac_cur[master].dvm && ac_cur[master].addr == line) return 1'b1;
    foreach (ac_q[master][i]) begin
      if (!ac_q[master][i].dvm && ac_q[master][i].addr == line) return 1'b1;
    end
    foreach (cr_wait[master][i]) begin
      if (!cr_wait[master][i].dvm && cr_wait[master][i].addr == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void drive_r(int unsigned master);
    read_txn txn;
    int unsigned eligible[$];
    if (r_cur[master] == null) begin
      foreach (rd_list[master][i]) begin
        if (rd_list[master][i].resolved && rd_list[master][i].ready_cycle <= cycle &&
            !older_same_id_read(master, i) &&
            !(rd_list[master][i].coherent &&
              snoop_of_line_open(master, rd_list[master][i].line))) begin
          eligible.push_back(i);
        end
      end
      if (eligible.size() == 0) return;
      r_cur[master] = (mode == MODE_RANDOM) ? rd_list[master][eligible[rand32() % eligible.size()]]
                                            : rd_list[master][eligible[0]];
    end
    if (mode == MODE_RANDOM && chance_pct(gap_pct)) return;
    txn = r_cur[master];
    rsp_next[master].r_valid = 1'b1;
    rsp_next[master].r.id    = txn.id;
    rsp_next[master].r.data  = txn.beat_data[txn.beat];
    rsp_next[master].r.resp  = txn.rresp;
    rsp_next[master].r.last  = txn.beat == txn.beat_data.size() - 1;
  endfunction

  function automatic void drive_b(int unsigned master);
    if (b_cur[master] == null) begin
      foreach (wr_list[master][i]) begin
        if (wr_list[master][i].done && wr_list[master][i].ready_cycle <= cycle &&
            !older_same_id_write(master, i)) begin
          b_cur[master] = wr_list[master][i];
          break;
        end
      end
    end
    if (b_cur[master] == null) return;
    rsp_next[master].b_valid = 1'b1;
    rsp_next[master].b.id    = b_cur[master].id;
    rsp_next[master].b.resp  = b_cur[master].bresp;
  endfunction

  function automatic void drive_ac(int unsigned master);
    if (ac_cur[master] == null) begin
      if (ac_q[master].size() == 0 || ac_q[master][0].send_cycle > cycle) return;
      // The second part of a DVM message follows the first at once
      if (stream_active && stream_phase_on && !ac_q[master][0].dvm) begin
        if (!stream_gate) return;
      end else if (mode == MODE_RANDOM && !ac_q[master][0].dvm && chance_pct(gap_pct)) begin
        return;
      end
      ac_cur[master] = ac_q[master].pop_front();
    end
    rsp_next[master].ac_valid   = 1'b1;
    rsp_next[master].ac.addr    = ac_cur[master].addr;
    rsp_next[master].ac.snoop   = ac_cur[master].snoop;
    rsp_next[master].ac.prot    = '0;
  endfunction

  function automatic logic ready_draw();
    return (mode != MODE_RANDOM) || chance_pct(ready_pct);
  endfunction

  // CD beats complete the oldest snoops that answered with DataTransfer
  function automatic void match_cd(int unsigned master);
    while (cd_wait[master].size() != 0 && cd_buf[master].size() >= Beats) begin
      snoop_txn snp;
      line_t data;
      snp = cd_wait[master].pop_front();
      for (int unsigned i = 0; i < Beats; i++) begin
        logic last;
        data[i*DataBits+:DataBits] = cd_buf[master].pop_front();
        last = cd_last_buf[master].pop_front();
        if (last != (i == Beats - 1)) begin
          ic_error($sformatf("master %0d: CDLAST %0b on beat %0d of %0d", master, last, i, Beats));
        end
      end
      snoop_done(snp, data);
    end
    if (cd_buf[master].size() != 0 && cd_wait[master].size() == 0 &&
        cr_wait[master].size() == 0) begin
      ic_error($sformatf("master %0d: CD data with no snoop answered with DataTransfer", master));
      cd_buf[master].delete();
      cd_last_buf[master].delete();
    end
  endfunction

  function automatic void reset_state();
    coh_wait.delete();
    line_lock.delete();
    round_open.delete();
    excl_addr.delete();
    excl_bytes.delete();
    phantom_open = 0;
    stream_open  = 0;
    for (int unsigned m = 0; m < NumMasters; m++) begin
      cr_release[m] = 0;
      cr_last_cycle[m] = 0;
      rd_list[m].delete();
      rack_q[m].delete();
      wr_list[m].delete();
      wack_q[m].delete();
      w_buf[m].delete();
      ac_q[m].delete();
      cr_wait[m].delete();
      cd_wait[m].delete();
      cd_buf[m].delete();
      cd_last_buf[m].delete();
      r_cur[m]         = null;
      b_cur[m]         = null;
      ac_cur[m]        = null;
      dvm_sync_open[m] = 0;
      stat_armed[m]    = 1'b0;
    end
  endfunction

  // Handshakes of one master, for short cases (+ace_trace=M, +ace_trace_from, +ace_trace_to)
  function automatic void trace(int unsigned m, ace_req_t req);
    if (int'(m) != trace_master || cycle < trace_from || (trace_to >= 0 && cycle > trace_to)) return;
    if (req.ar_valid && rsp_q[m].ar_ready) begin
      $display("[trace] %0d: m%0d AR id %0h addr 0x%0h snoop %b", cycle, m, req.ar.id, req.ar.addr,
               req.ar.snoop);
    end
    if (req.aw_valid && rsp_q[m].aw_ready) begin
      $display("[trace] %0d: m%0d AW id %0h addr 0x%0h snoop %b", cycle, m, req.aw.id, req.aw.addr,
               req.aw.snoop);
    end
    if (rsp_q[m].r_valid && req.r_ready && rsp_q[m].r.last) begin
      $display("[trace] %0d: m%0d R last id %0h resp %b", cycle, m, rsp_q[m].r.id, rsp_q[m].r.resp);
    end
    if (rsp_q[m].b_valid && req.b_ready) begin
      $display("[trace] %0d: m%0d B id %0h", cycle, m, rsp_q[m].b.id);
    end
    if (req.rack) $display("[trace] %0d: m%0d RACK", cycle, m);
    if (req.wack) $display("[trace] %0d: m%0d WACK", cycle, m);
    if (rsp_q[m].ac_valid && req.ac_ready) begin
      $display("[trace] %0d: m%0d AC %b addr 0x%0h", cycle, m, rsp_q[m].ac.snoop, rsp_q[m].ac.addr);
    end
    if (rsp_q[m].ac_valid && !req.ac_ready) begin
      $display("[trace] %0d: m%0d AC waits (%b addr 0x%0h)", cycle, m, rsp_q[m].ac.snoop,
               rsp_q[m].ac.addr);
    end
    if (req.cr_valid && rsp_q[m].cr_ready) begin
      $display("[trace] %0d: m%0d CR %b", cycle, m, req.cr.resp);
    end
    if (req.cd_valid && rsp_q[m].cd_ready && req.cd.last) $display("[trace] %0d: m%0d CD last", cycle, m);
  endfunction

  // One master's handshakes of the last cycle
  function automatic void take_handshakes(int unsigned m, ace_req_t req);
    if (trace_master >= 0) trace(m, req);
    if (req.ar_valid && rsp_q[m].ar_ready) accept_read(m, req);
    if (req.aw_valid && rsp_q[m].aw_ready) accept_write(m, req);
    if (req.w_valid && rsp_q[m].w_ready) begin
      w_beat beat;
      beat      = new();
      beat.data = req.w.data;
      beat.strb = req.w.strb;
      beat.last = req.w.last;
      w_buf[m].push_back(beat);
    end
    collect_w(m);

    if (rsp_q[m].r_valid && req.r_ready) begin
      read_txn txn;
      txn = r_cur[m];
      if (stat_armed[m]) begin
        stat_beats[m]++;
        if (stat_first_r[m] < 0) stat_first_r[m] = cycle;
        stat_last_r[m] = cycle;
      end
      txn.beat++;
      if (txn.beat == txn.beat_data.size()) begin
        foreach (rd_list[m][i]) begin
          if (rd_list[m][i] == txn) begin
            rd_list[m].delete(i);
            break;
          end
        end
        rack_q[m].push_back(txn);
        r_cur[m] = null;
      end
    end

    if (rsp_q[m].b_valid && req.b_ready) begin
      foreach (wr_list[m][i]) begin
        if (wr_list[m][i] == b_cur[m]) begin
          wr_list[m].delete(i);
          break;
        end
      end
      wack_q[m].push_back(b_cur[m]);
      b_cur[m] = null;
    end

    if (req.rack) begin
      if (rack_q[m].size() == 0) begin
        ic_error($sformatf("master %0d: RACK with no completed read", m));
      end else begin
        read_txn txn;
        txn = rack_q[m].pop_front();
        if (txn.locked) line_lock.delete(txn.line);
        // The cache drops the stores that merged into a failed fill up to its install, which
        // comes after the round was resolved and logged. Log the failure again at the RACK, which
        // follows the install, so that the scoreboard also counts those stores as maybe dropped.
        if (txn.locked && txn.rresp[1]) log_error(m, 1'b0, txn.addr, txn.rresp[1:0]);
        if (txn.coherent && txn.rresp[1]) begin
          err_rec_t rec;
          rec.master = m;
          rec.write  = 1'b0;
          rec.addr   = txn.line;
          rec.resp   = txn.rresp[1:0];
          rec.cycle  = cycle;
          err_acked.push_back(rec);
        end
        reads_done[m]++;
      end
    end
    if (req.wack) begin
      if (wack_q[m].size() == 0) begin
        ic_error($sformatf("master %0d: WACK with no completed write", m));
      end else begin
        void'(wack_q[m].pop_front());
        writes_done[m]++;
      end
    end

    if (rsp_q[m].ac_valid && req.ac_ready) begin
      if (stream_active && stream_phase_on) stream_ac[m]++;
      ac_cur[m].ac_cycle = cycle;
      cr_wait[m].push_back(ac_cur[m]);
      ac_cur[m] = null;
    end

    if (req.cr_valid && rsp_q[m].cr_ready) begin
      if (cr_wait[m].size() == 0) begin
        ic_error($sformatf("master %0d: CR with no snoop outstanding", m));
      end else begin
        snoop_txn snp;
        snoop_stat_t stat;
        snp        = cr_wait[m].pop_front();
        snp.cr     = req.cr.resp;
        stat.snoop    = snp.snoop;
        stat.addr     = snp.addr;
        stat.ac_cycle = snp.ac_cycle;
        stat.latency  = int'(cycle - snp.ac_cycle);
        snoop_stats[m].push_back(stat);
        snoops_done[m]++;
        if (cr_bound != 0 && !snp.dvm) check_cr_latency(m, snp);
        if (snp.dvm) begin
          if (req.cr.resp != '0) begin
            ic_error($sformatf("master %0d: DVM snoop answered with CR %b", m, req.cr.resp));
          end
          if (snp.dvm_sync) dvm_sync_open[m]++;
        end else if (req.cr.resp[dz_pkg::CrDataTransfer]) begin
          cd_wait[m].push_back(snp);
          if (cd_hold_cycles != 0) cd_hold_until[m] = cycle + longint'(cd_hold_cycles);
        end else begin
          if (req.cr.resp[dz_pkg::CrPassDirty]) begin
            ic_error($sformatf("master %0d: PassDirty without DataTransfer", m));
          end
          snoop_done(snp, '0);
        end
      end
    end

    if (req.cd_valid && rsp_q[m].cd_ready) begin
      cd_buf[m].push_back(req.cd.data);
      cd_last_buf[m].push_back(req.cd.last);
    end
    match_cd(m);
  endfunction

  // One master's channel values for the next cycle
  function automatic void next_values(int unsigned m, ace_req_t req);
    rsp_next[m].ar_ready = ready_draw();
    rsp_next[m].aw_ready = ready_draw() && !aw_hold[m];
    rsp_next[m].w_ready  = (cr_bound != 0 || ready_draw()) && !w_hold;
    rsp_next[m].cr_ready = (cr_bound != 0 || ready_draw()) && !cr_hold[m];
    rsp_next[m].cd_ready = (cr_bound != 0 || ready_draw()) && !cd_hold[m] &&
                           cycle >= cd_hold_until[m];

    // A valid channel holds until its handshake
    if (!rsp_q[m].r_valid || req.r_ready) begin
      rsp_next[m].r_valid = 1'b0;
      drive_r(m);
    end
    if (!rsp_q[m].b_valid || req.b_ready) begin
      rsp_next[m].b_valid = 1'b0;
      drive_b(m);
    end
    if (!rsp_q[m].ac_valid || req.ac_ready) begin
      rsp_next[m].ac_valid = 1'b0;
      drive_ac(m);
      if (stream_gate && !rsp_next[m].ac_valid) stream_starved[m]++;
    end
  endfunction

  // MAIN LOOP
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_state();
      rsp_q <= '0;
      cycle <= cycle + 1;
    end else begin
      cycle <= cycle + 1;
      rsp_next = rsp_q;
      for (int unsigned m = 0; m < NumMasters; m++) begin
        take_handshakes(m, ace_req_i[m]);
      end
      random_phantom();
      stream_step();
      start_coherent();
      for (int unsigned m = 0; m < NumMasters; m++) begin
        next_values(m, ace_req_i[m]);
      end
      rsp_q <= rsp_next;
    end
  end

  // CHECKER
  if (Checker) begin : gen_checker
    dz_tb_ace_checker #(
      .Cfg        (Cfg),
      .NumMasters (NumMasters),
      .ace_req_t  (ace_req_t),
      .ace_rsp_t  (ace_rsp_t)
    ) u_checker (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .ace_req_i (ace_req_i),
      .ace_rsp_i (ace_rsp_o)
    );
  end

  // ASSERTIONS
  for (genvar m = 0; m < NumMasters; m++) begin : gen_own_checks
    r_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_q[m].r_valid && !ace_req_i[m].r_ready |=> rsp_q[m].r_valid && $stable(rsp_q[m].r))
      else $error("dz_tb_ace_ic: R changed before its handshake");
    b_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_q[m].b_valid && !ace_req_i[m].b_ready |=> rsp_q[m].b_valid && $stable(rsp_q[m].b))
      else $error("dz_tb_ace_ic: B changed before its handshake");
    ac_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_q[m].ac_valid && !ace_req_i[m].ac_ready |=> rsp_q[m].ac_valid && $stable(rsp_q[m].ac))
      else $error("dz_tb_ace_ic: AC changed before its handshake");
  end

endmodule
