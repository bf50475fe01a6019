// Random traffic on the data array against a reference memory, with injected errors and queue pressure.
module tb_data_array #(
    parameter int unsigned Build  = 0,
    parameter int unsigned Cycles = 20000
);

  localparam dz_pkg::dz_cfg_t Cfg = dz_pkg::dz_build_cfg(Build);

  localparam int unsigned Ways = Cfg.ways;
  localparam int unsigned Sets = Cfg.sets;
  localparam int unsigned IdxBits = dz_pkg::dz_index_bits(Cfg);
  localparam int unsigned WayBits = dz_pkg::dz_way_bits(Cfg);
  localparam int unsigned Banks = dz_pkg::dz_banks(Cfg);
  localparam int unsigned BankBits = dz_pkg::dz_bank_bits(Cfg);
  localparam int unsigned DataBits = Cfg.core_data_bits;
  localparam int unsigned Words = dz_pkg::dz_bank_words(Cfg);
  localparam int unsigned CheckBits = dz_pkg::DzDataEccBits;
  localparam int unsigned CodeBits = dz_pkg::DzEccWordBits;
  localparam int unsigned RamBits = Words * CodeBits;
  localparam int unsigned FillLimit = Cfg.bank_queue_entries;
  localparam int unsigned AgeLimit = 8;
  localparam int unsigned Window = (Sets > 8) ? 8 : Sets;

  typedef logic [DataBits-1:0] data_t;
  typedef logic [Words-1:0] mask_t;

  typedef enum int {
    ErrNone,
    ErrSingle,
    ErrDouble
  } err_e;

  typedef struct {
    logic  known;
    data_t data;
    mask_t poison;
    err_e  err[Words];
    int    written;  // cycle of the last accepted write
  } word_t;

  typedef struct {
    logic               valid;
    logic [IdxBits-1:0] set;
    logic [WayBits-1:0] way;
    logic [Banks-1:0]   mask;
    data_t              data[Banks];
    mask_t              poison[Banks];
  } write_t;

  // DUT
  logic                                             clk;
  logic                                             rst_n;
  logic                                             lp_rd_en;
  logic [ IdxBits-1:0]                              lp_rd_set;
  logic [BankBits-1:0]                              lp_rd_bank;
  logic                                             lp_rd_protect;
  logic                                             lp_rd_gnt;
  logic [    Ways-1:0][DataBits-1:0]                lp_rd_data;
  logic [    Ways-1:0]                              lp_rd_ce;
  logic [    Ways-1:0]                              lp_rd_ue;
  logic [    Ways-1:0][   Words-1:0]                lp_rd_poison;
  logic [    Ways-1:0][   Words-1:0][CheckBits-1:0] lp_rd_syndrome;
  logic                                             mp_rd_en;
  logic [ IdxBits-1:0]                              mp_rd_set;
  logic [ WayBits-1:0]                              mp_rd_way;  // the way checked
  logic [    Ways-1:0]                              mp_rd_way_mask;
  logic [ WayBits-1:0]                              mp_rd_sel_way = '0;
  logic [   Banks-1:0]                              mp_rd_bank_mask;
  logic [   Banks-1:0][DataBits-1:0]                mp_rd_data;
  logic [   Banks-1:0]                              mp_rd_ce;
  logic [   Banks-1:0]                              mp_rd_ue;
  logic [   Banks-1:0][   Words-1:0]                mp_rd_poison;
  logic [   Banks-1:0][   Words-1:0][CheckBits-1:0] mp_rd_syndrome;
  logic                                             mp_wr_valid;
  logic [ IdxBits-1:0]                              mp_wr_set;
  logic [ WayBits-1:0]                              mp_wr_way;
  logic [   Banks-1:0]                              mp_wr_bank_mask;
  logic [   Banks-1:0][DataBits-1:0]                mp_wr_data;
  logic [   Banks-1:0][   Words-1:0]                mp_wr_poison;
  logic                                             mp_wr_space;
  logic                                             fl_wr_valid;
  logic                                             fill_hold;
  logic [1:0]                                       fill_hold_q = 2'b00;  // claims of stages 1 and 2 go on
  logic                                             fl_wr_ready;
  logic [ IdxBits-1:0]                              fl_wr_set;
  logic [ WayBits-1:0]                              fl_wr_way;
  logic [   Banks-1:0]                              fl_wr_bank_mask;
  logic [   Banks-1:0][DataBits-1:0]                fl_wr_data;
  logic [   Banks-1:0][   Words-1:0]                fl_wr_poison;
  logic                                             wq_empty;

  dz_data_array #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .lp_rd_en_i       (lp_rd_en),
      .lp_rd_set_i      (lp_rd_set),
      .lp_rd_bank_i     (lp_rd_bank),
      .lp_rd_protect_i  (lp_rd_protect),
      .lp_rd_gnt_o      (lp_rd_gnt),
      .lp_rd_data_o     (lp_rd_data),
      .lp_rd_ce_o       (lp_rd_ce),
      .lp_rd_ue_o       (lp_rd_ue),
      .lp_rd_poison_o   (lp_rd_poison),
      .lp_rd_syndrome_o (lp_rd_syndrome),
      .mp_rd_en_i       (mp_rd_en),
      .mp_rd_set_i      (mp_rd_set),
      .mp_rd_way_mask_i (mp_rd_way_mask),
      .mp_rd_bank_mask_i(mp_rd_bank_mask),
      .mp_rd_sel_way_i  (mp_rd_sel_way),
      .mp_rd_data_o     (mp_rd_data),
      .mp_rd_ce_o       (mp_rd_ce),
      .mp_rd_ue_o       (mp_rd_ue),
      .mp_rd_poison_o   (mp_rd_poison),
      .mp_rd_syndrome_o (mp_rd_syndrome),
      .mp_wr_valid_i    (mp_wr_valid),
      .mp_wr_set_i      (mp_wr_set),
      .mp_wr_way_i      (mp_wr_way),
      .mp_wr_bank_mask_i(mp_wr_bank_mask),
      .mp_wr_data_i     (mp_wr_data),
      .mp_wr_poison_i   (mp_wr_poison),
      .mp_wr_space_o    (mp_wr_space),
      .fl_wr_valid_i    (fl_wr_valid),
      .fl_wr_ready_o    (fl_wr_ready),
      .fl_wr_set_i      (fl_wr_set),
      .fl_wr_way_i      (fl_wr_way),
      .fl_wr_bank_mask_i(fl_wr_bank_mask),
      .fl_wr_data_i     (fl_wr_data),
      .fl_wr_poison_i   (fl_wr_poison),
      .fill_hold_o      (fill_hold),
      .wq_empty_o       (wq_empty)
  );

  // ERROR INJECTION
  // Flips bits of one stored RAM word, one generate branch per bank and way
  event                      inject;
  int unsigned               inject_bank;
  int unsigned               inject_way;
  logic        [IdxBits-1:0] inject_set;
  logic        [RamBits-1:0] inject_mask;

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_inject_bank
    for (genvar way = 0; way < Ways; way++) begin : gen_inject_way
      always @(inject) begin
        if ((inject_bank == bank) && (inject_way == way)) begin
          u_dut.gen_bank[bank].gen_way[way].u_ram.gen_flops.storage[inject_set] =
              u_dut.gen_bank[bank].gen_way[way].u_ram.gen_flops.storage[inject_set] ^ inject_mask;
        end
      end
    end
  end

  // REFERENCE MEMORY
  word_t mem[Sets][Ways][Banks];

  int cycle;
  int errors;
  int lp_checked;
  int mp_checked;
  int recent_checked;
  int same_cycle_checked;
  int ce_seen;
  int ue_seen;
  int poison_seen;
  int lp_denied;
  int fills_taken;
  int mp_pushes;

  task automatic check(string what, logic ok);
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR %0t %s", $time, what);
    end
  endtask

  function automatic data_t random_data();
    data_t value;
    for (int unsigned chunk = 0; chunk < (DataBits + 31) / 32; chunk++) begin
      value = data_t'({value, $urandom});
    end
    return value;
  endfunction

  function automatic logic [IdxBits-1:0] random_set();
    if ($urandom_range(0, 7) == 0) return IdxBits'($urandom_range(0, Sets - 1));
    return IdxBits'($urandom_range(0, Window - 1));
  endfunction

  function automatic logic [Banks-1:0] random_banks();
    logic [Banks-1:0] mask;
    if ($urandom_range(0, 3) == 0) return '1;
    mask = Banks'({$urandom, $urandom});
    if (mask == '0) mask[$urandom_range(0, Banks-1)] = 1'b1;
    return mask;
  endfunction

  function automatic mask_t random_poison();
    return ($urandom_range(0, 15) == 0) ? mask_t'($urandom) : '0;
  endfunction

  function automatic write_t random_write();
    write_t write;
    write.valid = 1'b1;
    write.set   = random_set();
    write.way   = WayBits'($urandom_range(0, Ways - 1));
    write.mask  = random_banks();
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      write.data[bank]   = random_data();
      write.poison[bank] = random_poison();
    end
    return write;
  endfunction

  task automatic apply_write(write_t write);
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (write.mask[bank]) begin
        mem[write.set][write.way][bank].known   = 1'b1;
        mem[write.set][write.way][bank].data    = write.data[bank];
        mem[write.set][write.way][bank].poison  = write.poison[bank];
        mem[write.set][write.way][bank].written = cycle;
        for (int unsigned word = 0; word < Words; word++) begin
          mem[write.set][write.way][bank].err[word] = ErrNone;
        end
      end
    end
  endtask

  // One bank word against the reference
  task automatic check_word(string port, word_t expected, logic [DataBits-1:0] data, logic ce,
                            logic ue, mask_t poison, logic [Words-1:0][CheckBits-1:0] syndrome);
    mask_t want_poison;
    logic  want_ce;
    if (!expected.known) return;
    want_poison = expected.poison;
    want_ce     = 1'b0;
    for (int unsigned word = 0; word < Words; word++) begin
      if (expected.err[word] == ErrDouble) want_poison[word] = 1'b1;
      if (expected.err[word] == ErrSingle) want_ce = 1'b1;
    end
    check($sformatf("%s poison %0b expected %0b", port, poison, want_poison),
          poison == want_poison);
    check($sformatf("%s ue %0b expected %0b", port, ue, want_poison != '0),
          ue == (want_poison != '0));
    check($sformatf("%s ce %0b expected %0b", port, ce, want_ce), ce == want_ce);
    for (int unsigned word = 0; word < Words; word++) begin
      if (!want_poison[word]) begin
        check($sformatf(
              "%s word %0d data %0h expected %0h",
              port,
              word,
              data[64*word+:64],
              expected.data[64*word+:64]
              ), data[64*word+:64] == expected.data[64*word+:64]);
      end
      if (expected.err[word] != ErrNone) begin
        check($sformatf("%s word %0d zero syndrome on an error", port, word), syndrome[word] != '0);
      end
    end
    if (want_ce) ce_seen++;
    if (want_poison != '0) begin
      if (expected.poison != '0) poison_seen++;
      else ue_seen++;
    end
    if (cycle - expected.written <= 3) recent_checked++;
    if (cycle - 1 == expected.written) same_cycle_checked++;
  endtask

  // STIMULUS STATE
  write_t                  stage            [  1:3];  // main-pipe writes in s1..s3
  write_t                  fill;
  logic                    issue;
  logic                    lp_pending;
  logic                    mp_pending;
  word_t                   lp_expected      [ Ways];
  word_t                   mp_expected      [Banks];
  logic        [Banks-1:0] mp_expected_mask;
  int unsigned             sticky_bank;
  int unsigned             sticky_left;

  task automatic idle_inputs();
    lp_rd_en        = 1'b0;
    lp_rd_set       = '0;
    lp_rd_bank      = '0;
    lp_rd_protect   = 1'b0;
    mp_rd_en        = 1'b0;
    mp_rd_set       = '0;
    mp_rd_way       = '0;
    mp_rd_way_mask  = '0;
    mp_rd_bank_mask = '0;
    mp_wr_valid     = 1'b0;
    mp_wr_set       = '0;
    mp_wr_way       = '0;
    mp_wr_bank_mask = '0;
    mp_wr_data      = '0;
    mp_wr_poison    = '0;
    fl_wr_valid     = 1'b0;
    fl_wr_set       = '0;
    fl_wr_way       = '0;
    fl_wr_bank_mask = '0;
    fl_wr_data      = '0;
    fl_wr_poison    = '0;
  endtask

  task automatic drive_mp_write(write_t write);
    mp_wr_valid     = write.valid;
    mp_wr_set       = write.set;
    mp_wr_way       = write.way;
    mp_wr_bank_mask = write.valid ? write.mask : '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      mp_wr_data[bank]   = write.data[bank];
      mp_wr_poison[bank] = write.poison[bank];
    end
  endtask

  task automatic drive_fill(write_t write);
    fl_wr_valid     = write.valid;
    fl_wr_set       = write.set;
    fl_wr_way       = write.way;
    fl_wr_bank_mask = write.valid ? write.mask : '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      fl_wr_data[bank]   = write.data[bank];
      fl_wr_poison[bank] = write.poison[bank];
    end
  endtask

  // Results of the reads issued in the previous cycle
  task automatic check_reads();
    if (lp_pending) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        check_word($sformatf("lp way %0d", way), lp_expected[way], lp_rd_data[way], lp_rd_ce[way],
                   lp_rd_ue[way], lp_rd_poison[way], lp_rd_syndrome[way]);
      end
      lp_checked++;
    end
    if (mp_pending) begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (mp_expected_mask[bank]) begin
          check_word($sformatf("mp bank %0d", bank), mp_expected[bank], mp_rd_data[bank],
                     mp_rd_ce[bank], mp_rd_ue[bank], mp_rd_poison[bank], mp_rd_syndrome[bank]);
        end
      end
      mp_checked++;
    end
    lp_pending = 1'b0;
    mp_pending = 1'b0;
  endtask

  // Accepted writes of this cycle, rule checks, then snapshots for this cycle's reads
  task automatic settle_cycle();
    logic mp_conflict;
    #1;
    mp_conflict = 1'b0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (mp_rd_en && mp_rd_bank_mask[bank] && lp_rd_en && (32'(lp_rd_bank) == bank)) begin
        mp_conflict = 1'b1;
      end
    end
    if (lp_rd_en) begin
      check("load read granted against a main-pipe read of its bank", !(mp_conflict && lp_rd_gnt));
      check("load read refused with every queue empty", lp_rd_gnt || mp_conflict || !wq_empty);
      if (!lp_rd_gnt) lp_denied++;
    end else begin
      check("grant without a load read", !lp_rd_gnt);
    end
    if (fl_wr_valid && mp_wr_valid && ((fl_wr_bank_mask & mp_wr_bank_mask) != '0)) begin
      check("fill taken in a bank the main pipe pushes to", !fl_wr_ready);
    end

    if (mp_wr_valid) begin
      apply_write(stage[3]);
      mp_pushes++;
    end
    if (fl_wr_valid && fl_wr_ready) begin
      apply_write(fill);
      fill.valid = 1'b0;
      fills_taken++;
    end

    if (lp_rd_en && lp_rd_gnt) begin
      lp_pending = 1'b1;
      for (int unsigned way = 0; way < Ways; way++)
      lp_expected[way] = mem[lp_rd_set][way][lp_rd_bank];
    end
    if (mp_rd_en) begin
      mp_pending = 1'b1;
      mp_expected_mask = mp_rd_bank_mask;
      for (int unsigned bank = 0; bank < Banks; bank++)
      mp_expected[bank] = mem[mp_rd_set][mp_rd_way][bank];
    end
  endtask

  // Flip one or two bits of a known, unpoisoned word while every queue is empty
  task automatic maybe_inject();
    int unsigned set;
    int unsigned way;
    int unsigned bank;
    int unsigned word;
    int unsigned first;
    int unsigned second;
    if (!wq_empty || ($urandom_range(0, 15) != 0)) return;
    set  = $urandom_range(0, Window - 1);
    way  = $urandom_range(0, Ways - 1);
    bank = $urandom_range(0, Banks - 1);
    word = $urandom_range(0, Words - 1);
    if (!mem[set][way][bank].known || mem[set][way][bank].poison[word] ||
        (mem[set][way][bank].err[word] != ErrNone))
      return;
    inject_set = IdxBits'(set);
    inject_way = way;
    inject_bank = bank;
    inject_mask = '0;
    first = $urandom_range(0, CodeBits - 1);
    inject_mask[CodeBits*word+first] = 1'b1;
    if ($urandom_range(0, 1) == 0) begin
      do second = $urandom_range(0, CodeBits - 1); while (second == first);
      inject_mask[CodeBits*word+second] = 1'b1;
      mem[set][way][bank].err[word] = ErrDouble;
    end else begin
      mem[set][way][bank].err[word] = ErrSingle;
    end
    ->inject;
    #1;
  endtask

  // Main-pipe write stages: an op is issued in stage 0 whenever the space flag
  // is high, whatever is in flight, and pushes in stage 3. Bursts issue every cycle.
  int unsigned burst_left;

  task automatic advance_mp_writes(logic allow);
    stage[3] = stage[2];
    stage[2] = stage[1];
    stage[1].valid = 1'b0;
    if (issue) stage[1] = random_write();
    if (burst_left == 0 && $urandom_range(0, 63) == 0) burst_left = $urandom_range(4, 16);
    if (burst_left > 0) burst_left--;
    issue = allow && mp_wr_space && !fill_hold && ((burst_left > 0) || ($urandom_range(0, 2) == 0));
    drive_mp_write(stage[3]);
  endtask

  // The main pipe stops issuing data accesses while the fill is held, and the operations already
  // in stages 1 and 2 still read
  always @(posedge clk) begin
    fill_hold_q <= {fill_hold_q[0], fill_hold};
  end

  task automatic random_reads(logic allow_mp);
    lp_rd_en = ($urandom_range(0, 9) < 8);
    if (sticky_left == 0 && $urandom_range(0, 31) == 0) begin
      sticky_bank = $urandom_range(0, Banks - 1);
      sticky_left = $urandom_range(8, 64);
    end
    if (sticky_left > 0) begin
      sticky_left--;
      lp_rd_bank = BankBits'(sticky_bank);
      lp_rd_en   = 1'b1;
    end else begin
      lp_rd_bank = BankBits'($urandom_range(0, Banks - 1));
    end
    lp_rd_set = random_set();
    lp_rd_protect = lp_rd_en && ($urandom_range(0, 3) == 0);
    mp_rd_en = allow_mp && !fill_hold_q[1] && ($urandom_range(0, 4) == 0);
    mp_rd_set = random_set();
    mp_rd_way = WayBits'($urandom_range(0, Ways - 1));
    mp_rd_way_mask = random_ways(mp_rd_way);
    mp_rd_bank_mask = random_banks();
  endtask

  // The main pipe reads every way or one named way and picks its way in the next cycle
  function automatic logic [Ways-1:0] random_ways(logic [WayBits-1:0] way);
    case ($urandom_range(0, 3))
      0:       return Ways'(1) << way;
      1:       return (Ways'(1) << way) | Ways'($urandom());
      default: return '1;
    endcase
  endfunction

  always @(posedge clk) begin
    if (mp_rd_en) mp_rd_sel_way <= mp_rd_way;
  end

  // STIMULUS
  initial begin
    clk = 1'b0;
    forever #50 clk = !clk;
  end

  initial begin
    int unsigned wait_cycles;
    int unsigned first_denied;

    errors             = 0;
    lp_checked         = 0;
    mp_checked         = 0;
    recent_checked     = 0;
    same_cycle_checked = 0;
    ce_seen            = 0;
    ue_seen            = 0;
    poison_seen        = 0;
    lp_denied          = 0;
    fills_taken        = 0;
    mp_pushes          = 0;
    cycle              = 0;
    issue              = 1'b0;
    lp_pending         = 1'b0;
    mp_pending         = 1'b0;
    sticky_left        = 0;
    burst_left         = 0;
    sticky_bank        = 0;
    fill.valid         = 1'b0;
    for (int unsigned index = 1; index <= 3; index++) stage[index].valid = 1'b0;
    for (int unsigned set = 0; set < Sets; set++) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        for (int unsigned bank = 0; bank < Banks; bank++) mem[set][way][bank].known = 1'b0;
      end
    end
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // RANDOM TRAFFIC
    for (int unsigned step = 0; step < Cycles; step++) begin
      @(negedge clk);
      cycle++;
      #1;
      check_reads();
      maybe_inject();
      advance_mp_writes(1'b1);
      if (!fill.valid && ($urandom_range(0, 2) == 0)) fill = random_write();
      drive_fill(fill);
      random_reads(1'b1);
      settle_cycle();
    end

    // Let the main-pipe writes in flight finish
    for (int unsigned step = 0; step < 4; step++) begin
      @(negedge clk);
      cycle++;
      #1;
      check_reads();
      advance_mp_writes(1'b0);
      drive_fill(fill);
      random_reads(1'b0);
      settle_cycle();
    end

    // DRAIN UNDER LOADS
    // With loads on every cycle and no new writes every queue empties within its age bound
    wait_cycles = 0;
    while (fill.valid || !wq_empty) begin
      @(negedge clk);
      cycle++;
      #1;
      check_reads();
      advance_mp_writes(1'b0);
      drive_fill(fill);
      random_reads(1'b0);
      lp_rd_en = 1'b1;
      settle_cycle();
      wait_cycles++;
      if (wait_cycles > (FillLimit + 3) * AgeLimit * Banks + 20) break;
    end
    check($sformatf("queues not empty %0d cycles after the last write", wait_cycles), wq_empty);

    // AGING
    // One queued write in a bank the load pipe reads every cycle takes the bank
    // after at most AgeLimit cycles of waiting
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      first_denied = 0;
      for (int unsigned step = 0; step < AgeLimit + 4; step++) begin
        @(negedge clk);
        cycle++;
        #1;
        check_reads();
        advance_mp_writes(1'b0);
        fill.valid = 1'b0;
        if (step == 0) begin
          fill = random_write();
          fill.mask = '0;
          fill.mask[bank] = 1'b1;
        end
        drive_fill(fill);
        random_reads(1'b0);
        lp_rd_en      = 1'b1;
        lp_rd_bank    = BankBits'(bank);
        lp_rd_protect = 1'b0;
        settle_cycle();
        if (!lp_rd_gnt && (first_denied == 0)) first_denied = step;
      end
      check($sformatf("aged write in bank %0d never took the bank", bank), first_denied != 0);
      check($sformatf("aged write in bank %0d waited %0d cycles", bank, first_denied),
            first_denied <= AgeLimit);
      check("aged write not drained", wq_empty);
    end

    // AGING UNDER PROTECTED READS
    // A protected read of the bank keeps it from a write that is urgent only by age. The write
    // drains in the first cycle the read is not protected.
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      int unsigned protected_denied;
      protected_denied = 0;
      first_denied = 0;
      for (int unsigned step = 0; step < AgeLimit + 6; step++) begin
        @(negedge clk);
        cycle++;
        #1;
        check_reads();
        advance_mp_writes(1'b0);
        fill.valid = 1'b0;
        if (step == 0) begin
          fill = random_write();
          fill.mask = '0;
          fill.mask[bank] = 1'b1;
        end
        drive_fill(fill);
        random_reads(1'b0);
        lp_rd_en      = 1'b1;
        lp_rd_bank    = BankBits'(bank);
        lp_rd_protect = (step < AgeLimit + 4);
        settle_cycle();
        if (!lp_rd_gnt && lp_rd_protect) protected_denied++;
        if (!lp_rd_gnt && (first_denied == 0)) first_denied = step;
      end
      check($sformatf("aged write in bank %0d took the bank from %0d protected reads", bank,
                      protected_denied), protected_denied == 0);
      check($sformatf("aged write in bank %0d drained at step %0d, not after the protected reads",
                      bank, first_denied), first_denied == AgeLimit + 4);
      check("aged write not drained after the protected reads", wq_empty);
    end

    // FULL QUEUE
    // Fills into a bank the load pipe reads every cycle: the queue takes the
    // bank once it holds FillLimit writes, before any entry is aged, also from
    // a protected read in every other bank
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      first_denied = 0;
      for (int unsigned step = 0; step < FillLimit + 3; step++) begin
        @(negedge clk);
        cycle++;
        #1;
        check_reads();
        advance_mp_writes(1'b0);
        if (!fill.valid) begin
          fill = random_write();
          fill.mask = '0;
          fill.mask[bank] = 1'b1;
        end
        drive_fill(fill);
        random_reads(1'b0);
        lp_rd_en      = 1'b1;
        lp_rd_bank    = BankBits'(bank);
        lp_rd_protect = bank[0];
        settle_cycle();
        if (!lp_rd_gnt && (first_denied == 0)) first_denied = step;
      end
      check($sformatf("full queue in bank %0d never took the bank", bank), first_denied != 0);
      check($sformatf(
            "full queue in bank %0d took the bank only after %0d cycles", bank, first_denied),
            first_denied <= FillLimit);
      for (int unsigned step = 0; step < (FillLimit + 3) * AgeLimit; step++) begin
        @(negedge clk);
        cycle++;
        #1;
        check_reads();
        idle_inputs();
        drive_fill(fill);
        settle_cycle();
        if (wq_empty && !fill.valid) break;
      end
      check("full queue not drained", wq_empty);
    end

    // FINAL IMAGE
    // Every written word read back through the main pipe
    @(negedge clk);
    cycle++;
    #1;
    check_reads();
    idle_inputs();
    settle_cycle();
    for (int unsigned set = 0; set < Sets; set++) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        logic any_known;
        any_known = 1'b0;
        for (int unsigned bank = 0; bank < Banks; bank++) any_known |= mem[set][way][bank].known;
        if (!any_known) continue;
        @(negedge clk);
        cycle++;
        #1;
        check_reads();
        idle_inputs();
        mp_rd_en        = 1'b1;
        mp_rd_set       = IdxBits'(set);
        mp_rd_way       = WayBits'(way);
        mp_rd_way_mask  = random_ways(mp_rd_way);
        mp_rd_bank_mask = '1;
        settle_cycle();
      end
    end
    @(negedge clk);
    #1;
    check_reads();
    idle_inputs();

    $display(
        "tb_data_array build %0d: %0d load reads, %0d main reads, %0d within 3 cycles of a write,",
        Build, lp_checked, mp_checked, recent_checked);
    $display("  %0d in the cycle of the write,", same_cycle_checked);
    $display("  %0d ce, %0d ue, %0d poisoned, %0d loads refused, %0d fills, %0d main-pipe writes",
             ce_seen, ue_seen, poison_seen, lp_denied, fills_taken, mp_pushes);
    if (lp_checked < int'(Cycles / 4) || mp_checked < int'(Cycles / 20) || recent_checked == 0 || same_cycle_checked == 0 ||
        ce_seen == 0 || ue_seen == 0 || poison_seen == 0 || lp_denied == 0 ||
        fills_taken < int'(Cycles / 20) || mp_pushes < int'(Cycles / 20)) begin
      $display("FAIL tb_data_array: too little was checked");
      $fatal(1);
    end
    if (errors != 0) begin
      $display("FAIL tb_data_array build %0d: %0d mismatches", Build, errors);
      $fatal(1);
    end
    $display("PASS tb_data_array build %0d", Build);
    $finish;
  end

endmodule
