// Bound checker of dz_evict_buffer: AW offered once clear of snoops, whole-line W, one free per B.
module dz_evict_buffer_sva #(
    parameter  dz_pkg::dz_cfg_t Cfg        = dz_pkg::DzL1Default,
    localparam int unsigned     Entries    = Cfg.evict_entries,
    localparam int unsigned     IdxBits    = dz_pkg::dz_log2(Cfg.evict_entries),
    localparam int unsigned     CountBits  = $clog2(Cfg.evict_entries + 1),
    localparam int unsigned     LineBits   = dz_pkg::dz_line_addr_bits(Cfg),
    localparam int unsigned     PipeSnoops = 3
) (
    input logic                                                      clk_i,
    input logic                                                      rst_ni,
    input logic                                                      evict_notify_i,
    input logic                                                      alloc_valid_i,
    input dz_evict_pkg::dz_evict_op_e                                alloc_op_i,
    input logic                       [   IdxBits-1:0]               alloc_idx_o,
    input logic                       [ CountBits-1:0]               free_count_o,
    input logic                       [   Entries-1:0]               ent_valid_o,
    input logic                       [   Entries-1:0][LineBits-1:0] ent_line_o,
    input logic                                                      snp_valid_i,
    input logic                       [   IdxBits-1:0]               snp_idx_i,
    input logic                       [PipeSnoops-1:0]               pipe_snoop_valid_i,
    input logic                       [PipeSnoops-1:0][LineBits-1:0] pipe_snoop_line_i,
    input logic                                                      aw_valid_o,
    input logic                                                      aw_ready_i,
    input logic                       [   IdxBits-1:0]               aw_idx_o,
    input logic                       [  LineBits-1:0]               aw_line_o,
    input dz_evict_pkg::dz_evict_op_e                                aw_op_o,
    input logic                                                      aw_unique_o,
    input logic                                                      w_valid_o,
    input logic                                                      w_ready_i,
    input logic                                                      w_last_o,
    input logic                       [   IdxBits-1:0]               w_idx_i,
    input logic                                                      b_valid_i,
    input logic                       [   IdxBits-1:0]               b_idx_i,
    input logic                                                      done_valid_o,
    input logic                       [   IdxBits-1:0]               done_idx_o,
    input logic                                                      done_cancel_o
);

  import dz_evict_pkg::*;

  localparam int unsigned Beats = dz_pkg::dz_beats(Cfg);

  logic alloc;
  logic aw_fire;
  logic w_fire;

  assign alloc   = alloc_valid_i && (evict_notify_i || alloc_op_i != DZ_EVICT_EVICT);
  assign aw_fire = aw_valid_o && aw_ready_i;
  assign w_fire  = w_valid_o && w_ready_i;

  // REFERENCE
  logic [Entries-1:0] occupied_q;
  logic [Entries-1:0] raised_q;  // AW taken
  int                 w_owed_q;
  int                 w_beat_q;
  int                 occupied_count;
  int unsigned        w_order_q     [$];  // entries of AWs with data, W not yet done

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q <= '0;
      raised_q   <= '0;
      w_owed_q   <= 0;
      w_beat_q   <= 0;
      w_order_q.delete();
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (aw_fire && aw_idx_o == IdxBits'(entry)) begin
          raised_q[entry] <= 1'b1;
        end
        if (done_valid_o && done_idx_o == IdxBits'(entry)) begin
          occupied_q[entry] <= 1'b0;
        end
        if (alloc && alloc_idx_o == IdxBits'(entry)) begin
          occupied_q[entry] <= 1'b1;
          raised_q[entry]   <= 1'b0;
        end
      end
      w_owed_q <= w_owed_q + int'(aw_fire && dz_evict_op_has_data(
          aw_op_o
      )) - int'(w_fire && w_last_o);
      if (w_fire) begin
        w_beat_q <= w_last_o ? 0 : w_beat_q + 1;
      end
      if (w_fire && w_last_o && w_order_q.size() != 0) begin
        void'(w_order_q.pop_front());
      end
      if (aw_fire && dz_evict_op_has_data(aw_op_o)) begin
        w_order_q.push_back(int'(aw_idx_o));
      end
    end
  end

  always_comb begin
    occupied_count = 0;
    for (int entry = 0; entry < Entries; entry++) begin
      occupied_count += int'(occupied_q[entry]);
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // PROPERTIES
  // An offer not taken is followed by a cycle without one, in which AC is open again
  evict_aw_offer_gap :
  assert property (aw_valid_o && !aw_ready_i |=> !aw_valid_o)
  else $error("dz_evict_buffer_sva: AW offered again right after an offer that was not taken");

  // The entry was chosen in the previous cycle or earlier, each time clear of snoops
  for (genvar stage = 0; stage < PipeSnoops; stage++) begin : gen_stage
    evict_aw_not_under_snoop :
    assert property (aw_valid_o |-> !(pipe_snoop_valid_i[stage] &&
                                      pipe_snoop_line_i[stage] == aw_line_o) && !($past(
        pipe_snoop_valid_i[stage]
    ) && $past(
        pipe_snoop_line_i[stage]
    ) == aw_line_o))
    else
      $error("dz_evict_buffer_sva: AW offered while a snoop in stage %0d held the line", stage + 1);
  end

  evict_aw_of_entry :
  assert property (aw_valid_o |-> occupied_q[aw_idx_o] && !raised_q[aw_idx_o]
                   && aw_line_o == ent_line_o[aw_idx_o])
  else $error("dz_evict_buffer_sva: AW %0d offered twice or for a free entry", aw_idx_o);

  evict_snoop_before_aw :
  assert property (snp_valid_i |-> occupied_q[snp_idx_i] && !raised_q[snp_idx_i])
  else $error("dz_evict_buffer_sva: snoop update to entry %0d after its AW", snp_idx_i);

  evict_w_behind_aw :
  assert property (w_fire |-> w_owed_q > 0)
  else $error("dz_evict_buffer_sva: W beat without an AW with data");

  evict_w_last_beat :
  assert property (w_fire |-> w_last_o == (w_beat_q == Beats - 1))
  else $error("dz_evict_buffer_sva: W burst is not one line long");

  // The W source entry is internal, so the bind passes it in
  evict_w_order_entry :
  assert property (w_fire |-> w_order_q.size() != 0 && int'(w_idx_i) == w_order_q[0]
                   && occupied_q[w_idx_i])
  else $error("dz_evict_buffer_sva: W beat from entry %0d out of AW order", w_idx_i);

  evict_b_frees_entry :
  assert property (b_valid_i |=> done_valid_o && done_idx_o == $past(b_idx_i) && !done_cancel_o)
  else
    $error("dz_evict_buffer_sva: B for entry %0d not reported in the next cycle", $past(b_idx_i));

  evict_done_of_occupied :
  assert property (done_valid_o |-> occupied_q[done_idx_o])
  else $error("dz_evict_buffer_sva: completion for free entry %0d", done_idx_o);

  evict_free_count :
  assert property (int'(free_count_o) == Entries - occupied_count
                   || (done_valid_o && int'(free_count_o) == Entries - occupied_count + 1))
  else
    $error(
        "dz_evict_buffer_sva: free count %0d with %0d entries in use", free_count_o, occupied_count
    );

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_entry
    for (genvar other = entry + 1; other < Entries; other++) begin : gen_other
      evict_one_entry_per_line :
      assert property (ent_valid_o[entry] && ent_valid_o[other]
                       |-> ent_line_o[entry] != ent_line_o[other])
      else $error("dz_evict_buffer_sva: entries %0d and %0d hold one line", entry, other);
    end
  end

endmodule

bind dz_evict_buffer dz_evict_buffer_sva #(
    .Cfg(Cfg)
) u_evict_buffer_sva (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .evict_notify_i    (evict_notify_i),
    .alloc_valid_i     (alloc_valid_i),
    .alloc_op_i        (alloc_op_i),
    .alloc_idx_o       (alloc_idx_o),
    .free_count_o      (free_count_o),
    .ent_valid_o       (ent_valid_o),
    .ent_line_o        (ent_line_o),
    .snp_valid_i       (snp_valid_i),
    .snp_idx_i         (snp_idx_i),
    .pipe_snoop_valid_i(pipe_snoop_valid_i),
    .pipe_snoop_line_i (pipe_snoop_line_i),
    .aw_valid_o        (aw_valid_o),
    .aw_ready_i        (aw_ready_i),
    .aw_idx_o          (aw_idx_o),
    .aw_line_o         (aw_line_o),
    .aw_op_o           (aw_op_o),
    .aw_unique_o       (aw_unique_o),
    .w_valid_o         (w_valid_o),
    .w_ready_i         (w_ready_i),
    .w_last_o          (w_last_o),
    .w_idx_i           (w_idx),
    .b_valid_i         (b_valid_i),
    .b_idx_i           (b_idx_i),
    .done_valid_o      (done_valid_o),
    .done_idx_o        (done_idx_o),
    .done_cancel_o     (done_cancel_o)
);
