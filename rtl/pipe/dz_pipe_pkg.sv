// Encodings passed between the access pipelines, the replay queue, the store-merge buffer and the atomics unit.
package dz_pipe_pkg;

  // REPLAY WAIT CONDITIONS
  typedef enum logic [2:0] {
    DZ_RQ_READY    = 3'd0,  // issue when the target pipe takes it
    DZ_RQ_MSHR     = 3'd1,  // a given MSHR is freed
    DZ_RQ_ANY_MSHR = 3'd2,  // any MSHR becomes free
    DZ_RQ_EVICT    = 3'd3,  // a given eviction entry completes
    DZ_RQ_WAY      = 3'd4,  // a way of the set is released
    DZ_RQ_BUSY     = 3'd5   // in a pipe
  } dz_rq_cond_e;

  // MAIN PIPE OPERATIONS
  typedef enum logic [3:0] {
    DZ_MP_INSTALL = 4'd0,  // fill install
    DZ_MP_SNOOP   = 4'd1,
    DZ_MP_LOAD    = 4'd2,  // replayed load that needs an MSHR
    DZ_MP_DRAIN   = 4'd3,  // store-merge buffer entry
    DZ_MP_AMO_RD  = 4'd4,  // atomic read half (AMO, LR)
    DZ_MP_AMO_WR  = 4'd5,  // atomic write half (AMO, SC)
    DZ_MP_CBO     = 4'd6,  // Zicbom or Zicboz by address
    DZ_MP_FLUSH   = 4'd7,  // whole-cache flush of one set and way
    DZ_MP_INIT    = 4'd8,  // reset sweep of one set
    DZ_MP_TOUCH   = 4'd9,  // PLRU update from a load hit
    DZ_MP_CLEAN   = 4'd10, // WriteClean answered: the line turns clean
    DZ_MP_SCRUB   = 4'd11, // repair or background scrub of one set and way
    DZ_MP_PREFETCH = 4'd12  // line read ahead of demand, dropped when it cannot proceed
  } dz_mp_op_e;

  // ERROR LOG CLASSES (ERR_STATUS BITS) AND SOURCES (ERR_TYPE.SOURCE)
  typedef enum logic [2:0] {
    DZ_EC_CE_DATA   = 3'd0,
    DZ_EC_UE_DATA   = 3'd1,
    DZ_EC_CE_TAG    = 3'd2,
    DZ_EC_UE_TAG    = 3'd3,
    DZ_EC_BUS_READ  = 3'd4,
    DZ_EC_BUS_WRITE = 3'd5,
    DZ_EC_POISON    = 3'd6
  } dz_err_class_e;

  typedef enum logic [2:0] {
    DZ_ES_LOAD      = 3'd0,
    DZ_ES_STORE     = 3'd1,
    DZ_ES_SNOOP     = 3'd2,
    DZ_ES_SCRUB     = 3'd3,
    DZ_ES_FILL      = 3'd4,
    DZ_ES_WRITEBACK = 3'd5,
    DZ_ES_MAINT     = 3'd6,
    DZ_ES_INNER     = 3'd7
  } dz_err_source_e;

  // RESULT OF A STORE-SIDE OPERATION (store-merge drain, atomic, maintenance)
  typedef enum logic [2:0] {
    DZ_SR_DONE  = 3'd0,  // performed
    DZ_SR_MSHR  = 3'd1,  // wait until the given MSHR is freed
    DZ_SR_RETRY = 3'd2,  // issue again later
    DZ_SR_ERROR = 3'd3,  // performed with an error (poisoned line, no way)
    DZ_SR_EVICT = 3'd4   // wait until the given eviction entry completes
  } dz_sr_kind_e;

  // ATOMIC OPERATIONS IN THE PIPE
  typedef enum logic [1:0] {
    DZ_AT_AMO = 2'd0,
    DZ_AT_LR  = 2'd1,
    DZ_AT_SC  = 2'd2
  } dz_at_kind_e;

  // DERIVED FROM THE CONFIGURATION
  // Each function reads only some fields of the struct
  /* verilator lint_off UNUSEDSIGNAL */

  // Main-pipe entry index, wide enough for an MSHR, eviction, snoop, replay or store-merge entry
  function automatic int unsigned dz_main_idx_bits(dz_pkg::dz_cfg_t cfg);
    int unsigned bits;
    bits = dz_pkg::dz_log2(cfg.mshrs);
    if (dz_pkg::dz_log2(cfg.evict_entries) > bits) begin
      bits = dz_pkg::dz_log2(cfg.evict_entries);
    end
    if (dz_pkg::dz_log2(cfg.snoop_entries) > bits) begin
      bits = dz_pkg::dz_log2(cfg.snoop_entries);
    end
    if (dz_pkg::dz_log2(cfg.replay_entries) > bits) begin
      bits = dz_pkg::dz_log2(cfg.replay_entries);
    end
    if (dz_pkg::dz_log2(cfg.smb_entries) > bits) begin
      bits = dz_pkg::dz_log2(cfg.smb_entries);
    end
    return bits;
  endfunction

  // MSHRs a prefetch must leave free for demand misses: a quarter of them, at least one
  function automatic int unsigned dz_pf_reserve(dz_pkg::dz_cfg_t cfg);
    return (cfg.mshrs / 4 > 1) ? cfg.mshrs / 4 : 1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
