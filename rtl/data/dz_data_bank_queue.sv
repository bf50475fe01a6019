// Write queue of one data bank, with read bypass and head aging.
module dz_data_bank_queue #(
    parameter  dz_pkg::dz_cfg_t Cfg       = dz_pkg::DzL1Default,
    localparam int unsigned     Ways      = Cfg.ways,
    localparam int unsigned     IdxBits   = dz_pkg::dz_index_bits(Cfg),
    localparam int unsigned     WayBits   = dz_pkg::dz_way_bits(Cfg),
    localparam int unsigned     DataBits  = Cfg.core_data_bits,
    localparam int unsigned     Words     = dz_pkg::dz_bank_words(Cfg),
    localparam int unsigned     FillLimit = Cfg.bank_queue_entries,
    localparam int unsigned     Entries   = FillLimit + 4,
    localparam int unsigned     CountBits = $clog2(Entries + 1)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Push
    input  logic                              push_i,
    input  logic [ IdxBits-1:0]               push_set_i,
    input  logic [ WayBits-1:0]               push_way_i,
    input  logic [DataBits-1:0]               push_data_i,
    input  logic [   Words-1:0]               push_poison_i,
    // Head and drain
    output logic                              head_valid_o,
    output logic [ IdxBits-1:0]               head_set_o,
    output logic [ WayBits-1:0]               head_way_o,
    output logic [DataBits-1:0]               head_data_o,
    output logic [   Words-1:0]               head_poison_o,
    input  logic                              pop_i,
    // Status
    output logic                              fill_space_o,   // a fill push fits
    output logic                              main_space_o,   // registered, four free slots
    output logic                              urgent_o,       // drain before the load pipe
    output logic                              empty_o,
    // Load-pipe bypass, every way of one set, results the next cycle
    input  logic                              lp_lookup_i,
    input  logic [ IdxBits-1:0]               lp_set_i,
    output logic [    Ways-1:0]               lp_hit_o,
    output logic [    Ways-1:0][DataBits-1:0] lp_data_o,
    output logic [    Ways-1:0][   Words-1:0] lp_poison_o,
    // Main-pipe bypass, one way, results the next cycle
    input  logic                              mp_lookup_i,
    input  logic [ IdxBits-1:0]               mp_set_i,
    input  logic [ WayBits-1:0]               mp_way_i,
    output logic                              mp_hit_o,
    output logic [DataBits-1:0]               mp_data_o,
    output logic [   Words-1:0]               mp_poison_o
);

  // Fills may use FillLimit entries and the four above them are kept for the
  // main pipe. It samples main_space_o in stage 0 and pushes in stage 3, so
  // up to four of its writes can be under way when the flag is read.
  //
  // Entries stay where they were pushed and one-hot pointers move, so a drain
  // only rotates the read pointer, and every read port is an AND-OR of the
  // entries under a one-hot select. A lookup registers the youngest matching
  // entry of each way, which stays valid in the next cycle because a bank
  // that is read is not drained in the same cycle and a push only writes a
  // free entry. The load pipe and the main pipe never look up one bank in the
  // same cycle, so they share the lookup registers.

  localparam int unsigned AgeLimit = 8;
  localparam int unsigned AgeBits = $clog2(AgeLimit);

  typedef logic [Entries-1:0] select_t;

  typedef struct packed {
    logic [DataBits-1:0] data;
    logic [Words-1:0]    poison;
  } word_t;

  typedef struct packed {
    logic [IdxBits-1:0] set;
    logic [WayBits-1:0] way;
    word_t              word;
  } entry_t;

  function automatic select_t rotate(select_t select);
    return {select[Entries-2:0], select[Entries-1]};
  endfunction

  function automatic entry_t read_entry(entry_t entries[Entries], select_t select);
    entry_t entry;
    entry = '0;
    for (int unsigned slot = 0; slot < Entries; slot++) begin
      entry |= entries[slot] & {$bits(entry_t) {select[slot]}};
    end
    return entry;
  endfunction

  function automatic word_t read_word(entry_t entries[Entries], select_t select);
    word_t word;
    word = '0;
    for (int unsigned slot = 0; slot < Entries; slot++) begin
      word |= entries[slot].word & {$bits(word_t) {select[slot]}};
    end
    return word;
  endfunction

  // Highest set bit, as one-hot
  function automatic select_t last_one(select_t value);
    select_t above;
    above = '0;
    for (int slot = Entries - 2; slot >= 0; slot--) begin
      above[slot] = above[slot+1] || value[slot+1];
    end
    return value & ~above;
  endfunction

  // STORAGE
  entry_t                  entries_q    [Entries];
  select_t                 valid_q;
  select_t                 rd_sel_q;
  select_t                 wr_sel_q;
  logic    [CountBits-1:0] count_q;
  logic    [CountBits-1:0] count_next;
  logic    [  AgeBits-1:0] head_age_q;
  logic                    main_space_q;
  entry_t                  push_entry;
  entry_t                  head;

  assign push_entry = '{
          set: push_set_i,
          way: push_way_i,
          word: '{data: push_data_i, poison: push_poison_i}
      };

  always_comb begin
    count_next = count_q;
    if (push_i && !pop_i) begin
      count_next = count_q + 1'b1;
    end else if (!push_i && pop_i) begin
      count_next = count_q - 1'b1;
    end
  end

  // Data entries carry no reset, only the valid bits mark them
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < Entries; slot++) begin
      if (push_i && wr_sel_q[slot]) begin
        entries_q[slot] <= push_entry;
      end
    end
  end

  // POINTERS, COUNT AND AGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      rd_sel_q     <= select_t'(1);
      wr_sel_q     <= select_t'(1);
      count_q      <= '0;
      head_age_q   <= '0;
      main_space_q <= 1'b0;
    end else begin
      valid_q <= (valid_q & ~(pop_i ? rd_sel_q : '0)) | (push_i ? wr_sel_q : '0);
      if (pop_i) begin
        rd_sel_q <= rotate(rd_sel_q);
      end
      if (push_i) begin
        wr_sel_q <= rotate(wr_sel_q);
      end
      count_q      <= count_next;
      main_space_q <= (32'(count_next) <= FillLimit);
      if (pop_i || (count_q == '0)) begin
        head_age_q <= '0;
      end else if (32'(head_age_q) < AgeLimit - 1) begin
        head_age_q <= head_age_q + 1'b1;
      end
    end
  end

  // STATUS
  assign empty_o = (count_q == '0);
  assign fill_space_o = (32'(count_q) < FillLimit);
  assign main_space_o = main_space_q;
  assign urgent_o = !empty_o && ((32'(count_q) >= FillLimit) || (32'(head_age_q) == AgeLimit - 1));

  assign head = read_entry(entries_q, rd_sel_q);
  assign head_valid_o = !empty_o;
  assign head_set_o = head.set;
  assign head_way_o = head.way;
  assign head_data_o = head.word.data;
  assign head_poison_o = head.word.poison;

  // SET MATCH
  // Both sets are compared ahead of the late lookup enables
  select_t               lp_set_match;
  select_t               mp_set_match;
  select_t               set_match;
  select_t               wrapped;  // below the read pointer, so pushed after the rest
  logic    [IdxBits-1:0] lookup_set;

  for (genvar slot = 0; slot < Entries; slot++) begin : gen_match
    assign lp_set_match[slot] = valid_q[slot] && (entries_q[slot].set == lp_set_i);
    assign mp_set_match[slot] = valid_q[slot] && (entries_q[slot].set == mp_set_i);
  end

  assign wrapped = rd_sel_q - 1'b1;

  always_comb begin
    if (lp_lookup_i) begin
      set_match  = lp_set_match;
      lookup_set = lp_set_i;
    end else begin
      set_match  = mp_set_match;
      lookup_set = mp_set_i;
    end
  end

  // YOUNGEST MATCH PER WAY
  // Wrapped entries are younger than the ones at or after the head, and a push
  // in the lookup cycle is the youngest of all.
  logic    [Ways-1:0] hit;
  select_t [Ways-1:0] select;

  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      select_t way_match;
      for (int unsigned slot = 0; slot < Entries; slot++) begin
        way_match[slot] = set_match[slot] && (32'(entries_q[slot].way) == way);
      end
      hit[way]    = way_match != '0;
      select[way] = last_one(((way_match & wrapped) != '0) ? (way_match & wrapped) : way_match);
      if (push_i && (push_set_i == lookup_set) && (32'(push_way_i) == way)) begin
        hit[way]    = 1'b1;
        select[way] = wr_sel_q;
      end
    end
  end

  // LOOKUP REGISTERS
  logic    [   Ways-1:0] lp_hit_q;
  logic                  mp_hit_q;
  select_t [   Ways-1:0] select_q;
  logic    [WayBits-1:0] mp_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lp_hit_q <= '0;
      mp_hit_q <= 1'b0;
    end else begin
      lp_hit_q <= lp_lookup_i ? hit : '0;
      mp_hit_q <= mp_lookup_i && hit[mp_way_i];
    end
  end

  always_ff @(posedge clk_i) begin
    if (lp_lookup_i || mp_lookup_i) begin
      select_q <= select;
    end
    if (mp_lookup_i) begin
      mp_way_q <= mp_way_i;
    end
  end

  // BYPASS DATA
  for (genvar way = 0; way < Ways; way++) begin : gen_lp_data
    word_t word;

    assign word             = read_word(entries_q, select_q[way]);
    assign lp_hit_o[way]    = lp_hit_q[way];
    assign lp_data_o[way]   = word.data;
    assign lp_poison_o[way] = word.poison;
  end

  assign mp_hit_o    = mp_hit_q;
  assign mp_data_o   = lp_data_o[mp_way_q];
  assign mp_poison_o = lp_poison_o[mp_way_q];

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({push_i, pop_i}))
  else $error("dz_data_bank_queue: unknown push or pop");

  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> (32'(count_q) < Entries))
  else $error("dz_data_bank_queue: push into a full queue");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_o)
  else $error("dz_data_bank_queue: pop of an empty queue");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !((lp_lookup_i || mp_lookup_i) && pop_i))
  else $error("dz_data_bank_queue: bank drained in a cycle it is read");

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= Entries)
  else $error("dz_data_bank_queue: count out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'($countones(valid_q)) == 32'(count_q))
  else $error("dz_data_bank_queue: valid entries and count disagree");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(lp_lookup_i && mp_lookup_i))
  else $error("dz_data_bank_queue: both pipes look up the bank in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(rd_sel_q) && $onehot(wr_sel_q))
  else $error("dz_data_bank_queue: pointer not one-hot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !empty_o |-> (valid_q & rd_sel_q) != '0)
  else $error("dz_data_bank_queue: head entry not valid");

  assert property (@(posedge clk_i) disable iff (!rst_ni) urgent_o |-> head_valid_o)
  else $error("dz_data_bank_queue: urgent without a head");
`endif

endmodule
