// Atomics unit: AMO, LR and SC through the main pipe, with the LR/SC reservation and its window.
module dz_amo_unit #(
    parameter  dz_pkg::dz_cfg_t Cfg       = dz_pkg::DzL1Default,
    parameter  type             ld_req_t  = logic,
    parameter  type             st_req_t  = logic,
    parameter  type             ld_rsp_t  = logic,
    parameter  type             st_rsp_t  = logic,
    localparam int unsigned     PaBits    = Cfg.pa_bits,
    localparam int unsigned     LineAddr  = dz_pkg::dz_line_addr_bits(Cfg),
    localparam int unsigned     WordBits  = Cfg.core_data_bits,
    localparam int unsigned     WordBytes = WordBits / 8,
    localparam int unsigned     BankBits  = dz_pkg::dz_bank_bits(Cfg),
    localparam int unsigned     MshrBits  = dz_pkg::dz_mshr_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,
    // Requests from the core port front end
    input logic lr_valid_i,
    output logic lr_ready_o,
    // An LR reaches the atomics unit only when cacheable, so its memory type and ordering ID
    // are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input ld_req_t lr_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic at_valid_i,
    output logic at_ready_o,
    input st_req_t at_req_i,
    output logic busy_o,
    // Release SC to NC or device memory, once earlier stores are performed
    output logic byp_valid_o,
    input logic byp_ready_i,
    output st_req_t byp_req_o,
    // Ordering against earlier stores
    input logic smb_empty_i,
    input logic stores_done_i,  // every earlier store performed
    input logic older_load_i,  // an older load of the line waits in the replay queue
    input logic snoop_hold_i,  // a snoop waits for an atomic to end, so none starts
    input logic store_error_i,  // a failure not yet reported by a fence or release atomic
    output logic store_error_take_o,
    output logic drain_all_o,
    // Main pipe
    output logic mp_valid_o,
    input logic mp_ready_i,
    output logic mp_write_o,
    output dz_pipe_pkg::dz_at_kind_e mp_kind_o,
    output logic [LineAddr-1:0] mp_line_o,
    output logic [BankBits-1:0] mp_bank_o,
    output logic [WordBits-1:0] mp_data_o,
    output logic [WordBytes-1:0] mp_mask_o,
    input logic mp_rsp_valid_i,
    input dz_pipe_pkg::dz_sr_kind_e mp_rsp_kind_i,
    input logic [MshrBits-1:0] mp_rsp_mshr_i,
    input logic mp_rsp_gen_i,  // generation of that MSHR
    input logic mp_rsp_fail_i,
    input logic [WordBits-1:0] mp_rsp_data_i,
    input logic mp_rsp_poison_i,
    input logic mshr_done_valid_i,
    input logic [MshrBits-1:0] mshr_done_idx_i,
    input logic mshr_done_gen_i,
    input logic mshr_done_err_i,
    // Reservation, lock and LR window
    output logic resv_valid_o,
    output logic [LineAddr-1:0] resv_line_o,
    input logic resv_clear_i,
    input logic byp_resv_clear_i,  // NC or device LR or SC
    output logic lock_valid_o,
    output logic [LineAddr-1:0] lock_line_o,
    output logic window_valid_o,
    output logic [LineAddr-1:0] window_line_o,
    input logic window_held_i,
    input logic [15:0] lr_window_i,
    // Responses
    output logic ld_rsp_valid_o,
    input logic ld_rsp_ready_i,
    output ld_rsp_t ld_rsp_o,
    output logic st_rsp_valid_o,
    input logic st_rsp_ready_i,
    output st_rsp_t st_rsp_o
);

  import dz_pkg::*;
  import dz_pipe_pkg::*;

  localparam int unsigned OffsetBits = dz_offset_bits(Cfg);
  localparam int unsigned WordOffsetBits = $clog2(WordBytes);
  localparam int unsigned Lanes = WordBits / 64;
  localparam int unsigned HistoryDepth = 3;

  typedef enum logic [3:0] {
    StIdle,
    StOrder,      // earlier stores drain
    StRead,
    StReadWait,
    StMshr,
    StCalc,       // ALU stage
    StWrite,
    StWriteWait,
    StBypass,
    StRespond
  } state_e;

  state_e                              state_q;
  dz_at_kind_e                         kind_q;
  dz_st_op_e                           op_q;
  logic        [           PaBits-1:0] addr_q;
  logic        [                  2:0] size_q;
  logic        [         WordBits-1:0] data_q;
  logic        [Cfg.core_tag_bits-1:0] tag_q;
  logic                                rl_q;
  logic                                bypass_q;  // NC or device SC, issued by the bypass
  st_req_t                             byp_req_q;
  logic        [         MshrBits-1:0] mshr_q;
  logic        [         WordBits-1:0] old_word_q;
  logic        [                 63:0] old_value_q;
  logic        [                 63:0] new_value_q;
  logic                                sc_fail_q;
  dz_err_e                             err_q;

  logic        [         LineAddr-1:0] line;
  logic        [         BankBits-1:0] bank;
  logic                                word32;

  assign line   = addr_q[PaBits-1:OffsetBits];
  assign word32 = (size_q == DzSizeWord);

  if (dz_banks(Cfg) > 1) begin : gen_bank
    assign bank = addr_q[OffsetBits-1:WordOffsetBits];
  end else begin : gen_one_bank
    assign bank = '0;
  end

  // OPERAND AND OLD VALUE
  logic [63:0] operand;
  logic [63:0] old_value;
  logic [63:0] lane_operand;
  logic [63:0] lane_old;

  if (Lanes > 1) begin : gen_lanes
    logic [$clog2(Lanes)-1:0] lane;
    assign lane         = addr_q[WordOffsetBits-1:3];
    assign lane_operand = data_q[32'(lane)*64+:64];
    assign lane_old     = mp_rsp_data_i[32'(lane)*64+:64];
  end else begin : gen_one_lane
    assign lane_operand = data_q;
    assign lane_old     = mp_rsp_data_i;
  end

  assign operand   = word32 ? {32'd0, addr_q[2] ? lane_operand[63:32] : lane_operand[31:0]} :
                     lane_operand;
  assign old_value = word32 ? {32'd0, addr_q[2] ? lane_old[63:32] : lane_old[31:0]} : lane_old;

  logic [63:0] alu_result;

  dz_amo_alu u_alu (
      .op_i     (op_q),
      .word_i   (word32),
      .old_i    (old_value_q),
      .operand_i(operand),
      .result_o (alu_result)
  );

  // Bytes written by the operation
  logic [WordBytes-1:0] byte_mask;

  always_comb begin
    logic [WordOffsetBits-1:0] byte_offset;
    logic [7:0] size_bytes;
    byte_offset = addr_q[WordOffsetBits-1:0];
    size_bytes  = 8'(1) << size_q;
    for (int unsigned byte_index = 0; byte_index < WordBytes; byte_index++) begin
      byte_mask[byte_index] = (byte_index >= 32'(byte_offset)) &&
                              (byte_index < 32'(byte_offset) + 32'(size_bytes));
    end
  end

  // MSHR FREE HISTORY
  // A free matches the atomic by index and generation, so a reused index never wakes it
  typedef struct packed {
    logic                valid;
    logic [MshrBits-1:0] idx;
    logic                gen;
  } free_event_t;

  free_event_t mshr_event;
  free_event_t mshr_history_q[HistoryDepth];
  logic        mshr_recent;
  logic        mshr_wake;
  logic        mshr_gen_q;

  assign mshr_event = '{valid: mshr_done_valid_i, idx: mshr_done_idx_i, gen: mshr_done_gen_i};

  function automatic logic event_match(free_event_t event_in, logic [MshrBits-1:0] idx, logic gen);
    return event_in.valid && (event_in.idx == idx) && (event_in.gen == gen);
  endfunction

  always_comb begin
    mshr_recent = event_match(mshr_event, mp_rsp_mshr_i, mp_rsp_gen_i);
    for (int unsigned depth = 0; depth < HistoryDepth; depth++) begin
      mshr_recent |= event_match(mshr_history_q[depth], mp_rsp_mshr_i, mp_rsp_gen_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned depth = 0; depth < HistoryDepth; depth++) begin
        mshr_history_q[depth] <= '0;
      end
    end else begin
      mshr_history_q[0] <= mshr_event;
      for (int unsigned depth = 1; depth < HistoryDepth; depth++) begin
        mshr_history_q[depth] <= mshr_history_q[depth-1];
      end
    end
  end

  assign mshr_wake = event_match(mshr_event, mshr_q, mshr_gen_q);

  // SEQUENCER
  logic accept_lr;
  logic accept_at;

  assign lr_ready_o = (state_q == StIdle) && !at_valid_i;
  assign at_ready_o = (state_q == StIdle);
  assign accept_at  = at_valid_i && at_ready_o;
  assign accept_lr  = lr_valid_i && lr_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      kind_q      <= DZ_AT_AMO;
      op_q        <= DZ_ST_AMO_SWAP;
      addr_q      <= '0;
      size_q      <= '0;
      data_q      <= '0;
      tag_q       <= '0;
      rl_q        <= 1'b0;
      bypass_q    <= 1'b0;
      byp_req_q   <= '0;
      mshr_q      <= '0;
      mshr_gen_q  <= 1'b0;
      old_word_q  <= '0;
      old_value_q <= '0;
      new_value_q <= '0;
      sc_fail_q   <= 1'b0;
      err_q       <= DZ_ERR_NONE;
    end else begin
      case (state_q)
        StIdle: begin
          sc_fail_q <= 1'b0;
          err_q     <= DZ_ERR_NONE;
          if (accept_at) begin
            state_q   <= StOrder;
            kind_q    <= (at_req_i.op == DZ_ST_SC) ? DZ_AT_SC : DZ_AT_AMO;
            op_q      <= at_req_i.op;
            addr_q    <= at_req_i.addr;
            size_q    <= at_req_i.size;
            data_q    <= at_req_i.data;
            tag_q     <= at_req_i.tag;
            rl_q      <= at_req_i.rl;
            bypass_q  <= at_req_i.mem != DZ_MEM_WB;
            byp_req_q <= at_req_i;
            // No AMO is performed outside the cache. It is refused with a bus error and changes
            // nothing, at once unless a release annotation orders it after earlier stores.
            if ((at_req_i.mem != DZ_MEM_WB) && (at_req_i.op != DZ_ST_SC)) begin
              old_value_q <= '0;
              err_q       <= DZ_ERR_BUS;
              if (!at_req_i.rl) begin
                state_q <= StRespond;
              end
            end
          end else if (accept_lr) begin
            state_q  <= StOrder;
            kind_q   <= DZ_AT_LR;
            addr_q   <= lr_req_i.addr;
            size_q   <= lr_req_i.size;
            tag_q    <= lr_req_i.tag;
            rl_q     <= 1'b0;
            bypass_q <= 1'b0;
          end
        end

        // A release atomic reports an earlier failed store as a fence does, and like every
        // atomic answered with an error it is not performed
        StOrder: begin
          if (store_error_take_o) begin
            err_q     <= DZ_ERR_BUS;
            sc_fail_q <= 1'b1;
            state_q   <= StRespond;
          end else if (bypass_q && smb_empty_i && (stores_done_i || !rl_q)) begin
            state_q <= (kind_q == DZ_AT_SC) ? StBypass : StRespond;
          end else if (!bypass_q && smb_empty_i && (stores_done_i || !rl_q) && !older_load_i &&
                       !snoop_hold_i) begin
            state_q <= (kind_q == DZ_AT_SC) ? StWrite : StRead;
          end
        end

        // The bypass answers the SC itself
        StBypass: begin
          if (byp_ready_i) begin
            state_q <= StIdle;
          end
        end

        StRead: begin
          if (mp_ready_i) begin
            state_q <= StReadWait;
          end
        end

        StReadWait: begin
          if (mp_rsp_valid_i) begin
            case (mp_rsp_kind_i)
              DZ_SR_DONE: begin
                old_word_q  <= mp_rsp_data_i;
                old_value_q <= old_value;
                if (mp_rsp_poison_i) begin
                  err_q   <= DZ_ERR_ECC;
                  state_q <= StRespond;
                end else begin
                  state_q <= (kind_q == DZ_AT_LR) ? StRespond : StCalc;
                end
              end
              DZ_SR_MSHR: begin
                mshr_q     <= mp_rsp_mshr_i;
                mshr_gen_q <= mp_rsp_gen_i;
                state_q    <= mshr_recent ? StRead : StMshr;
              end
              DZ_SR_ERROR: begin
                err_q   <= DZ_ERR_ECC;
                state_q <= StRespond;
              end
              default: state_q <= StRead;
            endcase
          end
        end

        // A failed fill ends the atomic with a bus error
        StMshr: begin
          if (mshr_wake) begin
            if (mshr_done_err_i) begin
              err_q   <= DZ_ERR_BUS;
              state_q <= StRespond;
            end else begin
              state_q <= StRead;
            end
          end
        end

        StCalc: begin
          new_value_q <= alu_result;
          state_q     <= StWrite;
        end

        StWrite: begin
          if (mp_ready_i) begin
            state_q <= StWriteWait;
          end
        end

        StWriteWait: begin
          if (mp_rsp_valid_i) begin
            case (mp_rsp_kind_i)
              DZ_SR_DONE: begin
                sc_fail_q <= mp_rsp_fail_i;
                state_q   <= StRespond;
              end
              DZ_SR_ERROR: begin
                err_q   <= DZ_ERR_ECC;
                state_q <= StRespond;
              end
              default: state_q <= (kind_q == DZ_AT_SC) ? StWrite : StRead;
            endcase
          end
        end

        StRespond: begin
          if ((kind_q == DZ_AT_LR) ? ld_rsp_ready_i : st_rsp_ready_i) begin
            state_q <= StIdle;
          end
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  assign busy_o             = (state_q != StIdle);
  assign store_error_take_o = (state_q == StOrder) && smb_empty_i && stores_done_i && rl_q &&
                              store_error_i;
  assign drain_all_o = (state_q == StOrder);

  // Main pipe request
  logic [WordBits-1:0] write_word;

  always_comb begin
    if (kind_q == DZ_AT_SC) begin
      write_word = data_q;
    end else if (word32) begin
      write_word = {(WordBits / 32) {new_value_q[31:0]}};
    end else begin
      write_word = {Lanes{new_value_q}};
    end
  end

  assign mp_valid_o = (state_q == StRead) || (state_q == StWrite);
  assign byp_valid_o = (state_q == StBypass);
  assign byp_req_o = byp_req_q;
  assign mp_write_o = (state_q == StWrite);
  assign mp_kind_o  = kind_q;
  assign mp_line_o  = line;
  assign mp_bank_o  = bank;
  assign mp_data_o  = write_word;
  assign mp_mask_o  = byte_mask;

  // RESERVATION AND WINDOW
  // A running window is never restarted, and none opens while a snoop to the line waits, so a
  // held snoop waits for at most one window.
  logic                resv_valid_q;
  logic [LineAddr-1:0] resv_line_q;
  logic [        15:0] window_q;
  logic                snoop_waiting_q;
  logic                lr_done;
  logic                lr_failed;

  assign lr_done = (state_q == StReadWait) && mp_rsp_valid_i && (mp_rsp_kind_i == DZ_SR_DONE) &&
                   (kind_q == DZ_AT_LR) && !mp_rsp_poison_i;

  // An LR answered with an error sets no reservation and still ends the one it replaces
  assign lr_failed = (state_q == StRespond) && (kind_q == DZ_AT_LR) && (err_q != DZ_ERR_NONE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_valid_q    <= 1'b0;
      resv_line_q     <= '0;
      window_q        <= '0;
      snoop_waiting_q <= 1'b0;
    end else begin
      if (window_q != '0) begin
        window_q <= window_q - 16'd1;
      end
      if (window_held_i) begin
        snoop_waiting_q <= 1'b1;
      end
      if (resv_clear_i || byp_resv_clear_i || lr_failed ||
          (store_error_take_o && (kind_q == DZ_AT_SC)) || (byp_valid_o && byp_ready_i)) begin
        resv_valid_q    <= 1'b0;
        window_q        <= '0;
        snoop_waiting_q <= 1'b0;
      end
      if (lr_done) begin
        resv_valid_q <= 1'b1;
        resv_line_q  <= line;
        if (resv_line_q != line) begin
          snoop_waiting_q <= 1'b0;
          window_q        <= lr_window_i;
        end else if ((window_q == '0) && !snoop_waiting_q) begin
          window_q <= lr_window_i;
        end
      end
    end
  end

  assign resv_valid_o = resv_valid_q;
  assign resv_line_o = resv_line_q;
  assign lock_valid_o   = (state_q == StCalc) || (state_q == StWrite) ||
                          ((state_q == StWriteWait) && (kind_q != DZ_AT_SC));
  assign lock_line_o = line;
  assign window_valid_o = resv_valid_q && (window_q != '0);
  assign window_line_o = resv_line_q;

  // Responses
  always_comb begin
    ld_rsp_o      = '0;
    ld_rsp_o.tag  = tag_q;
    ld_rsp_o.data = old_word_q;
    ld_rsp_o.err  = err_q;
    st_rsp_o      = '0;
    st_rsp_o.tag  = tag_q;
    st_rsp_o.data = (kind_q == DZ_AT_SC) ? {63'd0, sc_fail_q} : old_value_q;
    st_rsp_o.err  = err_q;
  end

  assign ld_rsp_valid_o = (state_q == StRespond) && (kind_q == DZ_AT_LR);
  assign st_rsp_valid_o = (state_q == StRespond) && (kind_q != DZ_AT_LR);


  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mp_rsp_valid_i |-> (state_q == StReadWait) || (state_q == StWriteWait))
  else $error("dz_amo_unit: main pipe answer without an operation in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mp_valid_o && !mp_ready_i |=> mp_valid_o && $stable(
      mp_line_o
  ))
  else $error("dz_amo_unit: request dropped before the main pipe took it");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (kind_q == DZ_AT_AMO) && !busy_o |-> !lock_valid_o)
  else $error("dz_amo_unit: line locked while idle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) lr_failed |=> !resv_valid_q)
  else $error("dz_amo_unit: reservation kept past a failed LR");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (state_q == StBypass) |-> bypass_q && (kind_q == DZ_AT_SC) && rl_q)
  else $error("dz_amo_unit: only a release SC to NC or device memory goes to the bypass");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   byp_valid_o && !$past(byp_valid_o) |-> $past(smb_empty_i && stores_done_i))
  else $error("dz_amo_unit: release SC passed to the bypass before earlier stores were performed");

  assert property (@(posedge clk_i) disable iff (!rst_ni) bypass_q && busy_o |-> !mp_valid_o)
  else $error("dz_amo_unit: NC or device atomic sent to the main pipe");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   st_rsp_valid_o && bypass_q && (kind_q == DZ_AT_AMO) |-> (err_q == DZ_ERR_BUS))
  else $error("dz_amo_unit: AMO to NC or device memory answered without a bus error");
`endif

endmodule
