// Bound checker of dz_pipe_replay: no request lost or issued twice, wake-ups at registration kept.
module dz_pipe_replay_sva #(
    parameter dz_pkg::dz_cfg_t Cfg = dz_pkg::DzL1Default,
    parameter int unsigned Window = 2,  // cycles from a lookup to its registration
    localparam int unsigned Entries = Cfg.replay_entries,
    localparam int unsigned IdxBits = dz_pkg::dz_log2(Entries),
    localparam int unsigned WaitBits = dz_pkg::dz_log2(
        (Cfg.mshrs > Cfg.evict_entries) ? Cfg.mshrs : Cfg.evict_entries
    ),
    localparam int unsigned TagBits = Cfg.core_tag_bits,
    localparam int unsigned CountBits = $clog2(Entries + 1)
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              alloc_valid_i,
    input logic [          2:0]              alloc_cond_i,
    input logic [ WaitBits-1:0]              alloc_wait_idx_i,
    input logic                              alloc_wait_gen_i,
    input logic                              lp_upd_valid_i,
    input logic [  IdxBits-1:0]              lp_upd_idx_i,
    input logic                              lp_upd_done_i,
    input logic [          2:0]              lp_upd_cond_i,
    input logic                              lp_upd_lost_i,
    input logic [ WaitBits-1:0]              lp_upd_wait_idx_i,
    input logic                              lp_upd_wait_gen_i,
    input logic                              mp_upd_valid_i,
    input logic [  IdxBits-1:0]              mp_upd_idx_i,
    input logic                              mp_upd_done_i,
    input logic [          2:0]              mp_upd_cond_i,
    input logic [ WaitBits-1:0]              mp_upd_wait_idx_i,
    input logic                              mp_upd_wait_gen_i,
    input logic                              lp_issue_valid_o,
    input logic                              lp_issue_ready_i,
    input logic [  IdxBits-1:0]              lp_issue_idx_o,
    input logic                              lp_issue_urgent_o,
    input logic                              mp_issue_valid_o,
    input logic                              mp_issue_ready_i,
    input logic [  IdxBits-1:0]              mp_issue_idx_o,
    input logic                              mshr_free_valid_i,
    input logic [ WaitBits-1:0]              mshr_free_idx_i,
    input logic                              mshr_free_gen_i,
    input logic                              evict_done_valid_i,
    input logic [ WaitBits-1:0]              evict_done_idx_i,
    input logic                              evict_done_gen_i,
    input logic [CountBits-1:0]              free_count_o,
    input logic [  Entries-1:0]              valid_q,
    input logic [  Entries-1:0][        2:0] cond_q,
    input logic [  Entries-1:0][TagBits-1:0] tag_q,
    input logic [  Entries-1:0]              free_onehot,
    input logic [  Entries-1:0]              lp_ready_vec,
    input logic [  Entries-1:0]              lost_q,
    input logic [  Entries-1:0]              urgent_q,
    input logic                              lp_hold_o,
    input logic                              clear_req_o,
    input logic                              clear_i
);

  import dz_pipe_pkg::*;

  logic lp_fire;
  logic mp_fire;

  assign lp_fire = lp_issue_valid_o && lp_issue_ready_i;
  assign mp_fire = mp_issue_valid_o && mp_issue_ready_i;

  // REFERENCE
  logic [Entries-1:0] in_pipe_q;
  int                 free_entries;
  // Events are kept by generation and index, {gen, idx}
  localparam int unsigned Keys = 2 ** (WaitBits + 1);

  logic               mshr_now     [Keys];
  logic               evict_now    [Keys];
  logic               mshr_seen    [1:Window] [Keys];  // events of the last cycles
  logic               evict_seen   [1:Window] [Keys];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_pipe_q <= '0;
      for (int depth = 1; depth <= Window; depth++) begin
        for (int index = 0; index < Keys; index++) begin
          mshr_seen[depth][index]  <= 1'b0;
          evict_seen[depth][index] <= 1'b0;
        end
      end
    end else begin
      if (lp_upd_valid_i) begin
        in_pipe_q[lp_upd_idx_i] <= 1'b0;
      end
      if (mp_upd_valid_i) begin
        in_pipe_q[mp_upd_idx_i] <= 1'b0;
      end
      if (lp_fire) begin
        in_pipe_q[lp_issue_idx_o] <= 1'b1;
      end
      if (mp_fire) begin
        in_pipe_q[mp_issue_idx_o] <= 1'b1;
      end
      for (int index = 0; index < Keys; index++) begin
        mshr_seen[1][index]  <= mshr_now[index];
        evict_seen[1][index] <= evict_now[index];
      end
      for (int depth = 2; depth <= Window; depth++) begin
        for (int index = 0; index < Keys; index++) begin
          mshr_seen[depth][index]  <= mshr_seen[depth-1][index];
          evict_seen[depth][index] <= evict_seen[depth-1][index];
        end
      end
    end
  end

  always_comb begin
    free_entries = 0;
    for (int entry = 0; entry < Entries; entry++) begin
      free_entries += int'(!valid_q[entry]);
    end
    for (int index = 0; index < Keys; index++) begin
      mshr_now[index]  = mshr_free_valid_i && int'({mshr_free_gen_i, mshr_free_idx_i}) == index;
      evict_now[index] = evict_done_valid_i && int'({evict_done_gen_i, evict_done_idx_i}) == index;
    end
  end

  // Whether a registration with this condition saw its event in the window
  function automatic logic event_seen(logic [2:0] cond, logic [WaitBits:0] wait_key);
    logic seen;
    logic mshr;
    logic evict;
    seen = 1'b0;
    for (int index = 0; index < Keys; index++) begin
      mshr  = mshr_now[index];
      evict = evict_now[index];
      for (int depth = 1; depth <= Window; depth++) begin
        mshr |= mshr_seen[depth][index];
        evict |= evict_seen[depth][index];
      end
      if (cond == DZ_RQ_MSHR && mshr && int'(wait_key) == index) begin
        seen = 1'b1;
      end
      if (cond == DZ_RQ_EVICT && evict && int'(wait_key) == index) begin
        seen = 1'b1;
      end
      if (cond == DZ_RQ_WAY && (mshr || evict)) begin
        seen = 1'b1;
      end
    end
    return seen;
  endfunction

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // PROPERTIES
  replay_free_count_safe :
  assert property (int'(free_count_o) <= free_entries)
  else
    $error("dz_pipe_replay_sva: free count %0d above %0d free entries", free_count_o, free_entries);

  replay_issues_differ :
  assert property (lp_issue_valid_o && mp_issue_valid_o |-> lp_issue_idx_o != mp_issue_idx_o)
  else $error("dz_pipe_replay_sva: one entry offered to both pipes");

  replay_lp_issue_waiting :
  assert property (lp_fire |-> valid_q[lp_issue_idx_o] && !in_pipe_q[lp_issue_idx_o])
  else $error("dz_pipe_replay_sva: entry %0d issued while in a pipe", lp_issue_idx_o);

  replay_mp_issue_waiting :
  assert property (mp_fire |-> valid_q[mp_issue_idx_o] && !in_pipe_q[mp_issue_idx_o])
  else $error("dz_pipe_replay_sva: entry %0d issued while in a pipe", mp_issue_idx_o);

  // Urgent loads: offered only in the cycle after a clear slot and then ahead of every other
  // load, after two held cycles, a clear slot asked for from registers while the hold is up and
  // an urgent entry is ready, and the hold kept while any entry is urgent
  replay_urgent_after_clear :
  assert property (lp_issue_valid_o && urgent_q[lp_issue_idx_o] |-> clear_i)
  else $error("dz_pipe_replay_sva: urgent entry %0d offered outside the cycle after a clear slot",
              lp_issue_idx_o);

  replay_urgent_first :
  assert property (clear_i && (lp_ready_vec & urgent_q) != '0 |->
                   lp_issue_valid_o && urgent_q[lp_issue_idx_o])
  else $error("dz_pipe_replay_sva: entry %0d offered ahead of an urgent entry after a clear slot",
              lp_issue_idx_o);

  replay_urgent_held :
  assert property (lp_issue_urgent_o |-> lp_hold_o && $past(lp_hold_o))
  else $error("dz_pipe_replay_sva: urgent entry offered without two held cycles");

  replay_clear_request :
  assert property (clear_req_o == (lp_hold_o && (lp_ready_vec & urgent_q) != '0))
  else $error("dz_pipe_replay_sva: clear request out of step with the ready urgent entries");

  replay_hold_while_urgent :
  assert property (urgent_q != '0 |=> lp_hold_o)
  else $error("dz_pipe_replay_sva: urgent entry without the main-pipe hold");

  replay_urgent_marked :
  assert property (lp_issue_urgent_o == (lp_issue_valid_o && urgent_q[lp_issue_idx_o]))
  else $error("dz_pipe_replay_sva: offer of entry %0d marked wrongly as urgent", lp_issue_idx_o);

  replay_urgent_lost :
  assert property ((urgent_q & ~lost_q) == '0)
  else $error("dz_pipe_replay_sva: urgent entry whose last pass kept its bank");

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_entry
    logic final_result;
    logic registers;
    logic [2:0] reg_cond;
    logic [WaitBits:0] reg_wait_key;

    assign final_result = (lp_upd_valid_i && int'(lp_upd_idx_i) == entry && lp_upd_done_i)
                       || (mp_upd_valid_i && int'(mp_upd_idx_i) == entry && mp_upd_done_i);

    always_comb begin
      registers    = 1'b0;
      reg_cond     = '0;
      reg_wait_key = '0;
      if (alloc_valid_i && free_onehot[entry]) begin
        registers    = 1'b1;
        reg_cond     = alloc_cond_i;
        reg_wait_key = {alloc_wait_gen_i, alloc_wait_idx_i};
      end else if (lp_upd_valid_i && int'(lp_upd_idx_i) == entry && !lp_upd_done_i) begin
        registers    = 1'b1;
        reg_cond     = lp_upd_cond_i;
        reg_wait_key = {lp_upd_wait_gen_i, lp_upd_wait_idx_i};
      end else if (mp_upd_valid_i && int'(mp_upd_idx_i) == entry && !mp_upd_done_i) begin
        registers    = 1'b1;
        reg_cond     = mp_upd_cond_i;
        reg_wait_key = {mp_upd_wait_gen_i, mp_upd_wait_idx_i};
      end
    end

    replay_request_kept :
    assert property (valid_q[entry] && !final_result |=> valid_q[entry] && $stable(tag_q[entry]))
    else $error("dz_pipe_replay_sva: waiting request in entry %0d lost or overwritten", entry);

    replay_urgent_second_loss :
    assert property (!urgent_q[entry] ##1 urgent_q[entry] |->
                     $past(lp_upd_valid_i && int'(lp_upd_idx_i) == entry && lp_upd_lost_i &&
                           lost_q[entry]))
    else $error("dz_pipe_replay_sva: entry %0d urgent without two lost passes in a row", entry);

    replay_wake_not_lost :
    assert property (registers && event_seen(
        reg_cond, reg_wait_key
    ) |=> cond_q[entry] == DZ_RQ_READY)
    else $error("dz_pipe_replay_sva: entry %0d sleeps on an event that has already come", entry);
  end

endmodule

bind dz_pipe_replay dz_pipe_replay_sva #(
    .Cfg(Cfg)
) u_pipe_replay_sva (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .alloc_valid_i     (alloc_valid_i),
    .alloc_cond_i      (alloc_cond_i),
    .alloc_wait_idx_i  (alloc_wait_idx_i),
    .alloc_wait_gen_i  (alloc_wait_gen_i),
    .lp_upd_valid_i    (lp_upd_valid_i),
    .lp_upd_idx_i      (lp_upd_idx_i),
    .lp_upd_done_i     (lp_upd_done_i),
    .lp_upd_cond_i     (lp_upd_cond_i),
    .lp_upd_lost_i     (lp_upd_lost_i),
    .lp_upd_wait_idx_i (lp_upd_wait_idx_i),
    .lp_upd_wait_gen_i (lp_upd_wait_gen_i),
    .mp_upd_valid_i    (mp_upd_valid_i),
    .mp_upd_idx_i      (mp_upd_idx_i),
    .mp_upd_done_i     (mp_upd_done_i),
    .mp_upd_cond_i     (mp_upd_cond_i),
    .mp_upd_wait_idx_i (mp_upd_wait_idx_i),
    .mp_upd_wait_gen_i (mp_upd_wait_gen_i),
    .lp_issue_valid_o  (lp_issue_valid_o),
    .lp_issue_ready_i  (lp_issue_ready_i),
    .lp_issue_idx_o    (lp_issue_idx_o),
    .lp_issue_urgent_o (lp_issue_urgent_o),
    .mp_issue_valid_o  (mp_issue_valid_o),
    .mp_issue_ready_i  (mp_issue_ready_i),
    .mp_issue_idx_o    (mp_issue_idx_o),
    .mshr_free_valid_i (mshr_free_valid_i),
    .mshr_free_idx_i   (mshr_free_idx_i),
    .mshr_free_gen_i   (mshr_free_gen_i),
    .evict_done_valid_i(evict_done_valid_i),
    .evict_done_idx_i  (evict_done_idx_i),
    .evict_done_gen_i  (evict_done_gen_i),
    .free_count_o      (free_count_o),
    .valid_q           (valid_q),
    .cond_q            (cond_q),
    .tag_q             (tag_q),
    .free_onehot       (free_onehot),
    .lp_ready_vec      (lp_ready_vec),
    .lost_q            (lost_q),
    .urgent_q          (urgent_q),
    .lp_hold_o         (lp_hold_o),
    .clear_req_o       (clear_req_o),
    .clear_i           (clear_i)
);
