// ============================================================================
// frc_seq_bufmgr.sv : frame buffer states, references and banks
// ============================================================================

`include "frc_assert.svh"

module frc_seq_bufmgr
  import frc_pkg::*;
  import frc_seq_pkg::*;
(
    input logic                    clk_i,
    // Assertions sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                    enable_i,
    input logic [BufCountBits-1:0] num_buffers_i,

    // capture
    output logic     free_valid_o,
    output frc_buf_t free_buf_o,
    input  logic     free_take_i,
    input  logic     src_accept_i,
    input  frc_buf_t src_buf_i,
    input  logic     src_discard_i,

    // listing
    input logic                  unlist_valid_i,
    input logic [MaxBuffers-1:0] unlist_mask_i,

    // references
    input logic          commit_i,
    input frc_seq_refs_t commit_refs_i,
    input logic          start_i,
    input logic          cancel_i,
    input logic          retire_i,

    // cache
    output logic                      inval_valid_o,
    output frc_buf_t                  inval_buf_o,
    input  logic                      inval_ready_i,
    output logic     [MaxBuffers-1:0] buf_bank_o
);

  typedef logic [MaxBuffers-1:0] buf_mask_t;

  function automatic buf_mask_t buf_onehot(frc_buf_t index);
    return buf_mask_t'(1) << index;
  endfunction

  function automatic buf_mask_t refs_mask(frc_seq_refs_t refs);
    buf_mask_t mask;
    mask = '0;
    if (refs.has_a) begin
      mask = mask | buf_onehot(refs.buf_a);
    end
    if (refs.has_b) begin
      mask = mask | buf_onehot(refs.buf_b);
    end
    return mask;
  endfunction

  function automatic frc_buf_t lowest(buf_mask_t mask);
    frc_buf_t index;
    index = '0;
    for (int i = MaxBuffers - 1; i >= 0; i--) begin
      if (mask[i]) begin
        index = frc_buf_t'(i);
      end
    end
    return index;
  endfunction

  frc_buf_state_e [MaxBuffers-1:0] state_q;
  frc_buf_state_e [MaxBuffers-1:0] state_d;
  buf_mask_t                       bank_q;
  buf_mask_t                       bank_d;
  buf_mask_t                       bank_set_q;
  buf_mask_t                       bank_set_d;

  // ==========================================================================
  // Offer to capture
  // ==========================================================================
  buf_mask_t                       free_mask;
  buf_mask_t                       in_use_range;

  always_comb begin
    for (int i = 0; i < MaxBuffers; i++) begin
      free_mask[i]    = state_q[i] == FRC_BUF_FREE;
      in_use_range[i] = BufCountBits'(i) < num_buffers_i;
    end
  end

  assign free_valid_o = |(free_mask & in_use_range);
  assign free_buf_o   = lowest(free_mask & in_use_range);

  // ==========================================================================
  // Scheduled frame
  // ==========================================================================
  logic          pending_valid_q;
  frc_seq_refs_t pending_refs_q;
  buf_mask_t     pending_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= 1'b0;
      pending_refs_q  <= '0;
    end else if (commit_i) begin
      pending_valid_q <= 1'b1;
      pending_refs_q  <= commit_refs_i;
    end else if (start_i || cancel_i) begin
      pending_valid_q <= 1'b0;
      pending_refs_q  <= '0;
    end
  end

  assign pending_mask = pending_valid_q ? refs_mask(pending_refs_q) : '0;

  // ==========================================================================
  // Started frames
  // ==========================================================================
  // A frame start numbers its frame start_number, and retires come in the
  // same order, so the frame that retire_i retires is retire_number. A
  // buffer stays named until the newest started frame that names it, last_q,
  // retires.
  //
  // Each number advances a cycle after its event, from a register that
  // already holds the number after it. The event then only selects between
  // two registers, because an increment in the cycle of the event puts
  // start_i or retire_i on a 64-bit carry chain.
  logic                               start_seen_q;
  logic                               retire_seen_q;
  frc_seq_frame_no_t                  started_q;
  frc_seq_frame_no_t                  started_next_q;
  frc_seq_frame_no_t                  retired_q;
  frc_seq_frame_no_t                  retired_next_q;
  frc_seq_frame_no_t                  start_number;
  frc_seq_frame_no_t                  retire_number;
  buf_mask_t                          named_q;
  buf_mask_t                          named_d;
  frc_seq_frame_no_t [MaxBuffers-1:0] last_q;
  buf_mask_t                          start_names;
  buf_mask_t                          last_retired;
  buf_mask_t                          released;
  buf_mask_t                          referenced;

  assign start_number  = start_seen_q ? started_next_q : started_q;
  assign retire_number = retire_seen_q ? retired_next_q : retired_q;
  assign start_names   = start_i ? pending_mask : '0;

  // The compares against retire_number feed named_q alone. The table and the
  // invalidation see a release a cycle later through referenced, which keeps
  // the 64-bit compares out of their paths.
  always_comb begin
    for (int i = 0; i < MaxBuffers; i++) begin
      last_retired[i] = last_q[i] == retire_number;
    end
  end

  assign released   = retire_i ? (named_q & last_retired) : '0;
  assign named_d    = (named_q & ~released) | start_names;
  assign referenced = named_q | pending_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_seen_q   <= 1'b0;
      retire_seen_q  <= 1'b0;
      started_q      <= '0;
      started_next_q <= SeqFrameBits'(1);
      retired_q      <= '0;
      retired_next_q <= SeqFrameBits'(1);
      named_q        <= '0;
      for (int i = 0; i < MaxBuffers; i++) begin
        last_q[i] <= '0;
      end
    end else begin
      start_seen_q  <= start_i;
      retire_seen_q <= retire_i;
      if (start_seen_q) begin
        started_q      <= started_next_q;
        started_next_q <= started_next_q + 1'b1;
      end
      if (retire_seen_q) begin
        retired_q      <= retired_next_q;
        retired_next_q <= retired_next_q + 1'b1;
      end
      named_q <= named_d;
      for (int i = 0; i < MaxBuffers; i++) begin
        if (start_names[i]) begin
          last_q[i] <= start_number;
        end
      end
    end
  end

  // ==========================================================================
  // Cache invalidation
  // ==========================================================================
  // One buffer at a time, lowest index first, held until the cache answers.
  logic      inval_valid_q;
  frc_buf_t  inval_buf_q;
  buf_mask_t inval_eligible;
  buf_mask_t inval_done;

  always_comb begin
    for (int i = 0; i < MaxBuffers; i++) begin
      inval_eligible[i] = state_q[i] == FRC_BUF_UNLISTED && !referenced[i];
    end
  end

  assign inval_done = (inval_valid_q && inval_ready_i) ? buf_onehot(inval_buf_q) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inval_valid_q <= 1'b0;
      inval_buf_q   <= '0;
    end else if (inval_valid_q) begin
      if (inval_ready_i) begin
        inval_valid_q <= 1'b0;
      end
    end else if (|inval_eligible) begin
      inval_valid_q <= 1'b1;
      inval_buf_q   <= lowest(inval_eligible);
    end
  end

  assign inval_valid_o = inval_valid_q;
  assign inval_buf_o   = inval_buf_q;

  // ==========================================================================
  // Buffer states
  // ==========================================================================
  buf_mask_t take_hit;
  buf_mask_t source_hit;
  buf_mask_t unlist_hit;

  assign take_hit   = free_take_i ? buf_onehot(free_buf_o) : '0;
  assign source_hit = src_accept_i ? buf_onehot(src_buf_i) : '0;
  assign unlist_hit = unlist_valid_i ? unlist_mask_i : '0;

  always_comb begin
    for (int i = 0; i < MaxBuffers; i++) begin
      state_d[i] = state_q[i];
      unique case (state_q[i])
        FRC_BUF_FREE: begin
          if (take_hit[i]) begin
            state_d[i] = FRC_BUF_WRITING;
          end
        end

        // A frame listed while disabled leaves the list at once.
        FRC_BUF_WRITING: begin
          if (source_hit[i]) begin
            if (src_discard_i) begin
              state_d[i] = FRC_BUF_FREE;
            end else if (enable_i) begin
              state_d[i] = FRC_BUF_LISTED;
            end else begin
              state_d[i] = FRC_BUF_UNLISTED;
            end
          end
        end

        FRC_BUF_LISTED: begin
          if (unlist_hit[i]) begin
            state_d[i] = FRC_BUF_UNLISTED;
          end
        end

        FRC_BUF_UNLISTED: begin
          if (inval_done[i]) begin
            state_d[i] = FRC_BUF_FREE;
          end
        end

        default: state_d[i] = FRC_BUF_FREE;
      endcase
    end
  end

  // ==========================================================================
  // Bank bits
  // ==========================================================================
  // A buffer takes its bank at its first scheduling, opposite to its
  // partner. A buffer first scheduled without a partner takes bank 0.
  buf_mask_t mask_a;
  buf_mask_t mask_b;
  logic      set_a;
  logic      set_b;
  logic      bank_a;
  logic      bank_b;

  assign mask_a = buf_onehot(commit_refs_i.buf_a);
  assign mask_b = buf_onehot(commit_refs_i.buf_b);
  assign set_a  = |(bank_set_q & mask_a);
  assign set_b  = |(bank_set_q & mask_b);
  assign bank_a = |(bank_q & mask_a);
  assign bank_b = |(bank_q & mask_b);

  always_comb begin
    bank_d     = bank_q;
    bank_set_d = bank_set_q;

    if (commit_i && commit_refs_i.has_a) begin
      if (!commit_refs_i.has_b) begin
        if (!set_a) begin
          bank_d     = bank_d & ~mask_a;
          bank_set_d = bank_set_d | mask_a;
        end
      end else if (set_a && !set_b) begin
        bank_d     = bank_a ? (bank_d & ~mask_b) : (bank_d | mask_b);
        bank_set_d = bank_set_d | mask_b;
      end else if (!set_a && set_b) begin
        bank_d     = bank_b ? (bank_d & ~mask_a) : (bank_d | mask_a);
        bank_set_d = bank_set_d | mask_a;
      end else if (!set_a && !set_b) begin
        bank_d     = (bank_d & ~mask_a) | mask_b;
        bank_set_d = bank_set_d | mask_a | mask_b;
      end
    end

    // Cleared on the return to FREE
    bank_d     = bank_d & ~inval_done;
    bank_set_d = bank_set_d & ~inval_done;
  end

  assign buf_bank_o = bank_q;

  // ==========================================================================
  // Table registers
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < MaxBuffers; i++) begin
        state_q[i] <= FRC_BUF_FREE;
      end
      bank_q     <= '0;
      bank_set_q <= '0;
    end else begin
      state_q    <= state_d;
      bank_q     <= bank_d;
      bank_set_q <= bank_set_d;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  buf_mask_t take_refs;

  assign take_refs = commit_i ? refs_mask(commit_refs_i) : '0;

  `FRC_ASSERT(TakeOffered, free_take_i |-> free_valid_o)
  `FRC_ASSERT(SourceInRange, src_accept_i |-> |source_hit)
  `FRC_ASSERT(CommitAlone, commit_i |-> !start_i && !cancel_i)
  `FRC_ASSERT(StartAlone, start_i |-> !cancel_i)
  `FRC_ASSERT(CommitDistinct,
              commit_i && commit_refs_i.has_b |-> commit_refs_i.buf_a != commit_refs_i.buf_b)
  `FRC_ASSERT(CommitNeedsA, commit_i && commit_refs_i.has_b |-> commit_refs_i.has_a)
  `FRC_ASSERT(RetireKnown, retire_i |-> start_number != retire_number)
  `FRC_ASSERT(StartNoWrap, start_i |-> start_number + 1'b1 != retire_number)
  `FRC_ASSERT(InvalReadyValid, inval_ready_i |-> inval_valid_o)
  `FRC_ASSERT_STABLE(InvalStable, inval_valid_o, inval_ready_i, inval_buf_o)
  `FRC_ASSERT(InvalEligible, inval_valid_o |-> |(inval_eligible & buf_onehot(inval_buf_o)))
  `FRC_ASSERT(BanksDiffer,
              commit_i && commit_refs_i.has_b |-> (|(bank_d & mask_a)) != (|(bank_d & mask_b)))
  `FRC_COVER(ManyInFlight, start_number - retire_number > SeqFrameBits'(MaxBuffers))
  `FRC_COVER(InvalWait, inval_valid_o && !inval_ready_i)

  for (genvar i = 0; i < MaxBuffers; i++) begin : gen_buffer_checks
    `FRC_ASSERT(TakeFreeUnreferenced,
                take_hit[i] |-> state_q[i] == FRC_BUF_FREE && !referenced[i])
    `FRC_ASSERT(SourceOfWriting, source_hit[i] |-> state_q[i] == FRC_BUF_WRITING)
    `FRC_ASSERT(UnlistOfListed, unlist_hit[i] |-> state_q[i] == FRC_BUF_LISTED)
    `FRC_ASSERT(ReferenceOfListed, take_refs[i] |-> state_q[i] == FRC_BUF_LISTED)
    `FRC_ASSERT(NamedListed,
                named_q[i] |-> state_q[i] inside {FRC_BUF_LISTED, FRC_BUF_UNLISTED})
    `FRC_ASSERT(LastInFlight, named_q[i] |-> last_q[i] - retire_number < start_number - retire_number)
    `FRC_ASSERT(WrittenUnreferenced,
                state_q[i] inside {FRC_BUF_FREE, FRC_BUF_WRITING} |-> !referenced[i])
    `FRC_ASSERT(FreeWithoutBank,
                state_q[i] inside {FRC_BUF_FREE, FRC_BUF_WRITING} |-> !bank_set_q[i])
    `FRC_COVER(NamedTwice, start_names[i] && named_q[i] && !released[i])
  end

endmodule
