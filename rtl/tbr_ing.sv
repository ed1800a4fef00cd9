// Input stream parser that matches packets to queued descriptors and builds group and RE records.
module tbr_ing
  import tbr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // INPUT STREAM
    input  logic                 i_s_tvalid,
    output logic                 o_s_tready,
    input  logic [   AXIS_W-1:0] i_s_tdata,
    input  logic                 i_s_tlast,
    input  logic [IN_USER_W-1:0] i_s_tuser,

    // DESCRIPTORS AND ABORT
    input  desc_view_t [NUM_CARRIERS-1:0] i_desc_view,
    output logic       [NUM_CARRIERS-1:0] o_desc_pop,
    input  logic       [NUM_CARRIERS-1:0] i_abort,
    output logic       [NUM_CARRIERS-1:0] o_abort_done,
    output logic       [NUM_CARRIERS-1:0] o_framing_inc,
    output logic                          o_block_framing_inc,

    // RECORDS
    output logic     o_grp_valid,
    input  logic     i_grp_ready,
    output grp_rec_t o_grp,
    output logic     o_re_valid,
    input  logic     i_re_ready,
    output re_rec_t  o_re,

    // RE RECORDS ENTERING THE RE BUFFER
    output logic [          1:0] o_rec_count,
    output logic [CAR_IDX_W-1:0] o_rec_carrier
);

  // CONSTANTS
  localparam int WORD_W = 32;
  localparam int QIDX_W = $clog2(DESC_DEPTH);

  typedef enum logic [2:0] {
    ST_IDLE,    // no open packet
    ST_ORPHAN,  // beats without a packet, counted once
    ST_DROP,    // rest of a dropped or aborted packet
    ST_EXCESS,  // beats after a complete symbol
    ST_ACTIVE,
    ST_HEADER,  // header steps pending
    ST_CLOSE    // erased REs being issued
  } parse_state_e;

  typedef enum logic [2:0] {
    PH_CH0,
    PH_CH1,
    PH_COV0,
    PH_COV1,
    PH_RE
  } phase_e;

  // PARSER STATE
  parse_state_e                                state_r;
  parse_state_e                                state_nxt;
  parse_state_e                                ret_r;  // state after a close-out
  parse_state_e                                ret_nxt;
  job_t                                        job_r;
  job_t                                        job_nxt;
  logic         [       EXP_W-1:0]             exp_r;
  logic         [       EXP_W-1:0]             exp_nxt;
  logic         [    SIGMA2_W-1:0]             sigma2_r;
  logic         [    SIGMA2_W-1:0]             sigma2_nxt;
  phase_e                                      phase_r;
  phase_e                                      phase_nxt;
  logic         [  GROUP_ID_W-1:0]             grp_idx_r;  // group index within the symbol
  logic         [  GROUP_ID_W-1:0]             grp_idx_nxt;
  logic         [     GROUP_W-1:0]             re_in_grp_r;
  logic         [     GROUP_W-1:0]             re_in_grp_nxt;
  logic         [    NUM_RE_W-1:0]             re_idx_r;
  logic         [    NUM_RE_W-1:0]             re_idx_nxt;
  logic         [  GROUP_ID_W-1:0]             next_group_id_r;  // id of the next group record
  logic         [  GROUP_ID_W-1:0]             next_group_id_nxt;
  logic         [  GROUP_ID_W-1:0]             group_id_r;
  logic         [  GROUP_ID_W-1:0]             group_id_nxt;
  logic         [             1:0][AXIS_W-1:0] chan_r;
  logic         [             1:0][AXIS_W-1:0] chan_nxt;
  logic         [             1:0][AXIS_W-1:0] cov_r;
  logic         [             1:0][AXIS_W-1:0] cov_nxt;

  // Header waiting behind a close-out
  logic         [   CAR_IDX_W-1:0]             hdr_car_r;
  logic         [   CAR_IDX_W-1:0]             hdr_car_nxt;
  logic                                        hdr_found_r;
  logic                                        hdr_found_nxt;
  logic         [      QIDX_W-1:0]             hdr_ahead_r;
  logic         [      QIDX_W-1:0]             hdr_ahead_nxt;
  logic         [       EXP_W-1:0]             hdr_exp_r;
  logic         [       EXP_W-1:0]             hdr_exp_nxt;
  logic         [    SIGMA2_W-1:0]             hdr_sigma2_r;
  logic         [    SIGMA2_W-1:0]             hdr_sigma2_nxt;
  logic                                        hdr_tlast_r;
  logic                                        hdr_tlast_nxt;
  logic                                        hdr_drop_r;
  logic                                        hdr_drop_nxt;

  // Close-out of missing REs
  job_t                                        close_job_r;
  job_t                                        close_job_nxt;
  logic         [    NUM_RE_W-1:0]             close_idx_r;
  logic         [    NUM_RE_W-1:0]             close_idx_nxt;

  // Beat or erased RE handed to the record stage
  logic                                        stage_load;
  logic                                        stage_two;
  logic                                        stage_erased;
  job_t                                        stage_job;
  logic         [    NUM_RE_W-1:0]             stage_index;
  logic                                        stage_grp_first;
  logic         [  GROUP_ID_W-1:0]             stage_group_id;
  logic         [       EXP_W-1:0]             stage_exp;
  logic         [      AXIS_W-1:0]             stage_data;

  logic         [NUM_CARRIERS-1:0]             framing_r;
  logic         [NUM_CARRIERS-1:0]             framing_nxt;
  logic                                        block_r;
  logic                                        block_nxt;
  logic         [NUM_CARRIERS-1:0]             abort_done_r;
  logic         [NUM_CARRIERS-1:0]             pop_r;
  logic         [NUM_CARRIERS-1:0]             pop_nxt;

  // BEAT DECODE
  logic                                        accept;
  beat_kind_e                                  beat_kind;
  logic         [  GROUP_ID_W-1:0]             beat_group;
  logic                                        is_header;
  logic         [   CAR_IDX_W-1:0]             live_car;
  logic         [    SYMBOL_W-1:0]             live_symbol;
  logic         [       EXP_W-1:0]             live_exp;
  logic         [    SIGMA2_W-1:0]             live_sigma2;
  logic         [  DESC_DEPTH-1:0]             live_valid;
  desc_t        [  DESC_DEPTH-1:0]             live_entry;
  logic                                        live_abort;
  logic                                        live_found;
  logic         [      QIDX_W-1:0]             live_ahead;
  beat_kind_e                                  expect_kind;
  logic         [     GROUP_W-1:0]             re_left;
  logic         [    NUM_RE_W-1:0]             re_step;
  logic                                        group_done;
  logic                                        symbol_done;
  logic                                        job_abort;
  logic                                        close_abort;
  logic                                        close_last;

  // HEADER STEP
  logic                                        step_go;
  logic         [   CAR_IDX_W-1:0]             step_car;
  logic                                        step_found;
  logic         [      QIDX_W-1:0]             step_ahead;
  logic         [       EXP_W-1:0]             step_exp;
  logic         [    SIGMA2_W-1:0]             step_sigma2;
  logic                                        step_tlast;
  logic                                        step_drop;
  logic                                        step_job;
  desc_t                                       step_entry;
  logic                                        step_built;
  logic         [NUM_CARRIERS-1:0]             step_onehot;
  logic         [NUM_CARRIERS-1:0]             job_onehot;
  logic                                        hdr_abort;

  // RECORD STAGE
  grp_rec_t                                    grp_in;
  logic                                        grp_push;
  logic                                        grp_room;
  logic                                        re_room;
  logic                                        accepting;

  assign beat_kind   = beat_kind_e'(i_s_tuser[1:0]);
  assign beat_group  = i_s_tuser[5:2];
  assign is_header   = beat_kind == BEAT_HEADER;
  assign live_car    = i_s_tdata[CAR_IDX_W-1:0];
  assign live_symbol = i_s_tdata[7:4];
  assign live_exp    = i_s_tdata[11:8];
  assign live_sigma2 = i_s_tdata[63:32];

  // QUEUE VIEW
  // The registered pop reaches tbr_cmd a cycle after the claim, so the claimed
  // entry is taken off the view here for that cycle.
  desc_view_t [NUM_CARRIERS-1:0] view;

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      view[c] = i_desc_view[c];
      if (pop_r[c]) begin
        view[c].valid = i_desc_view[c].valid >> 1;
        view[c].job   = !i_desc_view[c].job;
        for (int i = 0; i < DESC_DEPTH - 1; i++) begin
          view[c].entry[i] = i_desc_view[c].entry[i+1];
        end
      end
    end
  end

  // CARRIER LOOKUPS
  always_comb begin
    live_valid = '0;
    live_entry = '0;
    live_abort = 1'b0;
    step_job = 1'b0;
    step_entry = '0;
    step_built = 1'b0;
    step_onehot = '0;
    job_onehot = '0;
    job_abort = 1'b0;
    close_abort = 1'b0;
    hdr_abort = 1'b0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (live_car == CAR_IDX_W'(c)) begin
        live_valid = view[c].valid;
        live_entry = view[c].entry;
        live_abort = i_abort[c];
      end
      if (step_car == CAR_IDX_W'(c)) begin
        step_job       = view[c].job;
        step_entry     = view[c].entry[0];
        step_built     = 1'b1;
        step_onehot[c] = 1'b1;
      end
      if (job_r.carrier == CAR_IDX_W'(c)) begin
        job_onehot[c] = 1'b1;
        job_abort     = i_abort[c] && state_r == ST_ACTIVE;
      end
      if (close_job_r.carrier == CAR_IDX_W'(c)) begin
        close_abort = i_abort[c] && state_r == ST_CLOSE;
      end
      if (hdr_car_r == CAR_IDX_W'(c)) begin
        hdr_abort = i_abort[c];
      end
    end
  end

  // First queued entry with the header's symbol
  always_comb begin
    live_found = 1'b0;
    live_ahead = '0;
    for (int i = DESC_DEPTH - 1; i >= 0; i--) begin
      if (live_valid[i] && live_entry[i].symbol == live_symbol) begin
        live_found = 1'b1;
        live_ahead = QIDX_W'(i);
      end
    end
  end

  // EXPECTED BEAT
  always_comb begin
    case (phase_r)
      PH_CH0, PH_CH1:   expect_kind = BEAT_CHANNEL;
      PH_COV0, PH_COV1: expect_kind = BEAT_COV;
      default:          expect_kind = BEAT_RE;
    endcase
  end

  assign re_left     = job_r.desc.group - re_in_grp_r;
  assign re_step     = (re_left >= GROUP_W'(2)) ? NUM_RE_W'(2) : NUM_RE_W'(1);
  assign group_done  = re_left <= GROUP_W'(2);
  assign symbol_done = phase_r == PH_RE && (re_idx_r + re_step) == job_r.desc.num_re;
  assign close_last  = close_idx_r == close_job_r.desc.num_re - 1'b1;

  assign accepting   = state_r inside {ST_IDLE, ST_ORPHAN, ST_DROP, ST_EXCESS, ST_ACTIVE};
  assign o_s_tready  = i_rst_n && accepting && re_room && grp_room;
  assign accept      = i_s_tvalid && o_s_tready;

  // Header step source: a waiting header, or a header accepted with no open symbol
  always_comb begin
    step_go     = 1'b0;
    step_car    = hdr_car_r;
    step_found  = hdr_found_r;
    step_ahead  = hdr_ahead_r;
    step_exp    = hdr_exp_r;
    step_sigma2 = hdr_sigma2_r;
    step_tlast  = hdr_tlast_r;
    step_drop   = hdr_drop_r || hdr_abort;
    if (state_r == ST_HEADER) begin
      step_go = 1'b1;
    end else if (accept && is_header && !(state_r == ST_ACTIVE && !job_abort)) begin
      step_go     = 1'b1;
      step_car    = live_car;
      step_found  = live_found;
      step_ahead  = live_ahead;
      step_exp    = live_exp;
      step_sigma2 = live_sigma2;
      step_tlast  = i_s_tlast;
      step_drop   = live_abort;
    end
  end

  // PARSER
  always_comb begin
    state_nxt         = state_r;
    ret_nxt           = ret_r;
    job_nxt           = job_r;
    exp_nxt           = exp_r;
    sigma2_nxt        = sigma2_r;
    phase_nxt         = phase_r;
    grp_idx_nxt       = grp_idx_r;
    re_in_grp_nxt     = re_in_grp_r;
    re_idx_nxt        = re_idx_r;
    next_group_id_nxt = next_group_id_r;
    group_id_nxt      = group_id_r;
    chan_nxt          = chan_r;
    cov_nxt           = cov_r;
    hdr_car_nxt       = hdr_car_r;
    hdr_found_nxt     = hdr_found_r;
    hdr_ahead_nxt     = hdr_ahead_r;
    hdr_exp_nxt       = hdr_exp_r;
    hdr_sigma2_nxt    = hdr_sigma2_r;
    hdr_tlast_nxt     = hdr_tlast_r;
    hdr_drop_nxt      = hdr_drop_r || hdr_abort;
    close_job_nxt     = close_job_r;
    close_idx_nxt     = close_idx_r;
    stage_load        = 1'b0;
    stage_two         = 1'b0;
    stage_erased      = 1'b0;
    stage_job         = job_r;
    stage_index       = re_idx_r;
    stage_grp_first   = 1'b0;
    stage_group_id    = group_id_r;
    stage_exp         = exp_r;
    stage_data        = i_s_tdata;
    grp_push          = 1'b0;
    framing_nxt       = '0;
    block_nxt         = 1'b0;
    pop_nxt           = '0;

    // BEATS
    if (accept && is_header) begin
      if (state_r == ST_ACTIVE && !job_abort) begin
        // Close the open symbol first, the header waits
        framing_nxt    = job_onehot;
        close_job_nxt  = job_r;
        close_idx_nxt  = re_idx_r;
        ret_nxt        = ST_HEADER;
        state_nxt      = ST_CLOSE;
        hdr_car_nxt    = live_car;
        hdr_found_nxt  = live_found;
        hdr_ahead_nxt  = live_ahead;
        hdr_exp_nxt    = live_exp;
        hdr_sigma2_nxt = live_sigma2;
        hdr_tlast_nxt  = i_s_tlast;
        hdr_drop_nxt   = live_abort;
      end
    end else if (accept) begin
      case (state_r)
        ST_IDLE: begin
          block_nxt = 1'b1;
          state_nxt = i_s_tlast ? ST_IDLE : ST_ORPHAN;
        end
        ST_ORPHAN, ST_DROP, ST_EXCESS: begin
          if (i_s_tlast) begin
            state_nxt = ST_IDLE;
          end
        end
        ST_ACTIVE: begin
          if (job_abort) begin
            state_nxt = i_s_tlast ? ST_IDLE : ST_DROP;
          end else if (beat_kind != expect_kind || beat_group != grp_idx_r) begin
            framing_nxt   = job_onehot;
            close_job_nxt = job_r;
            close_idx_nxt = re_idx_r;
            ret_nxt       = i_s_tlast ? ST_IDLE : ST_DROP;
            state_nxt     = ST_CLOSE;
          end else begin
            case (phase_r)
              PH_CH0: begin
                chan_nxt[0] = i_s_tdata;
                phase_nxt   = PH_CH1;
              end
              PH_CH1: begin
                chan_nxt[1] = i_s_tdata;
                phase_nxt   = job_r.desc.irc ? PH_COV0 : PH_RE;
              end
              PH_COV0: begin
                cov_nxt[0] = i_s_tdata;
                phase_nxt  = PH_COV1;
              end
              PH_COV1: begin
                cov_nxt[1] = i_s_tdata;
                phase_nxt  = PH_RE;
              end
              default: begin
                stage_load      = 1'b1;
                stage_two       = re_step == NUM_RE_W'(2);
                stage_grp_first = re_in_grp_r == '0;
                if (re_in_grp_r == '0) begin
                  grp_push          = 1'b1;
                  stage_group_id    = next_group_id_r;
                  group_id_nxt      = next_group_id_r;
                  next_group_id_nxt = next_group_id_r + 1'b1;
                end
                re_idx_nxt = re_idx_r + re_step;
                if (group_done) begin
                  re_in_grp_nxt = '0;
                  grp_idx_nxt   = grp_idx_r + 1'b1;
                  phase_nxt     = PH_CH0;
                end else begin
                  re_in_grp_nxt = re_in_grp_r + GROUP_W'(re_step);
                end
              end
            endcase
            if (symbol_done) begin
              framing_nxt = i_s_tlast ? '0 : job_onehot;
              state_nxt   = i_s_tlast ? ST_IDLE : ST_EXCESS;
            end else if (i_s_tlast) begin
              framing_nxt   = job_onehot;
              close_job_nxt = job_r;
              close_idx_nxt = re_idx_nxt;
              ret_nxt       = ST_IDLE;
              state_nxt     = ST_CLOSE;
            end
          end
        end
        default: ;
      endcase
    end else if (job_abort) begin
      state_nxt = ST_DROP;
    end

    // ERASED REs
    if (state_r == ST_CLOSE) begin
      if (close_abort) begin
        state_nxt = ret_r;
      end else if (re_room) begin
        stage_load     = 1'b1;
        stage_erased   = 1'b1;
        stage_job      = close_job_r;
        stage_index    = close_idx_r;
        stage_group_id = '0;
        stage_data     = '0;
        close_idx_nxt  = close_idx_r + 1'b1;
        if (close_last) begin
          state_nxt = ret_r;
        end
      end
    end

    // HEADER STEP
    if (step_go) begin
      if (step_drop) begin
        state_nxt = step_tlast ? ST_IDLE : ST_DROP;
      end else if (!step_built) begin
        block_nxt = 1'b1;
        state_nxt = step_tlast ? ST_IDLE : ST_DROP;
      end else if (!step_found) begin
        framing_nxt = step_onehot;
        state_nxt   = step_tlast ? ST_IDLE : ST_DROP;
      end else begin
        pop_nxt       = step_onehot;
        close_idx_nxt = '0;
        if (step_ahead != '0) begin
          // Entry ahead of the match: closed out, header keeps waiting
          framing_nxt           = step_onehot;
          close_job_nxt.carrier = step_car;
          close_job_nxt.job     = step_job;
          close_job_nxt.desc    = step_entry;
          ret_nxt               = ST_HEADER;
          state_nxt             = ST_CLOSE;
          hdr_car_nxt           = step_car;
          hdr_found_nxt         = 1'b1;
          hdr_ahead_nxt         = step_ahead - 1'b1;
          hdr_exp_nxt           = step_exp;
          hdr_sigma2_nxt        = step_sigma2;
          hdr_tlast_nxt         = step_tlast;
          hdr_drop_nxt          = 1'b0;
        end else begin
          job_nxt.carrier = step_car;
          job_nxt.job     = step_job;
          job_nxt.desc    = step_entry;
          exp_nxt         = step_exp;
          sigma2_nxt      = step_sigma2;
          phase_nxt       = PH_CH0;
          grp_idx_nxt     = '0;
          re_in_grp_nxt   = '0;
          re_idx_nxt      = '0;
          close_job_nxt   = job_nxt;
          if (step_tlast) begin
            // Header with TLAST: the symbol ends before its first beat
            framing_nxt = step_onehot;
            ret_nxt     = ST_IDLE;
            state_nxt   = ST_CLOSE;
          end else begin
            state_nxt = ST_ACTIVE;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= ST_IDLE;
      ret_r           <= ST_IDLE;
      phase_r         <= PH_CH0;
      grp_idx_r       <= '0;
      re_in_grp_r     <= '0;
      re_idx_r        <= '0;
      next_group_id_r <= '0;
      group_id_r      <= '0;
      hdr_car_r       <= '0;
      hdr_found_r     <= 1'b0;
      hdr_ahead_r     <= '0;
      hdr_tlast_r     <= 1'b0;
      hdr_drop_r      <= 1'b0;
      close_idx_r     <= '0;
      framing_r       <= '0;
      block_r         <= 1'b0;
      abort_done_r    <= '0;
      pop_r           <= '0;
    end else begin
      state_r         <= state_nxt;
      ret_r           <= ret_nxt;
      phase_r         <= phase_nxt;
      grp_idx_r       <= grp_idx_nxt;
      re_in_grp_r     <= re_in_grp_nxt;
      re_idx_r        <= re_idx_nxt;
      next_group_id_r <= next_group_id_nxt;
      group_id_r      <= group_id_nxt;
      hdr_car_r       <= hdr_car_nxt;
      hdr_found_r     <= hdr_found_nxt;
      hdr_ahead_r     <= hdr_ahead_nxt;
      hdr_tlast_r     <= hdr_tlast_nxt;
      hdr_drop_r      <= hdr_drop_nxt;
      close_idx_r     <= close_idx_nxt;
      framing_r       <= framing_nxt;
      block_r         <= block_nxt;
      abort_done_r    <= i_abort;
      pop_r           <= pop_nxt;
    end
  end

  // Job fields and stored beats
  always_ff @(posedge i_clk) begin
    job_r        <= job_nxt;
    exp_r        <= exp_nxt;
    sigma2_r     <= sigma2_nxt;
    chan_r       <= chan_nxt;
    cov_r        <= cov_nxt;
    hdr_exp_r    <= hdr_exp_nxt;
    hdr_sigma2_r <= hdr_sigma2_nxt;
    close_job_r  <= close_job_nxt;
  end

  assign o_framing_inc       = framing_r;
  assign o_block_framing_inc = block_r;
  assign o_abort_done        = abort_done_r;

  assign o_desc_pop          = pop_r;

  // GROUP RECORD
  always_comb begin
    logic [2*AXIS_W-1:0] words;
    words           = {chan_r[1], chan_r[0]};
    grp_in          = '0;
    grp_in.job      = job_r;
    grp_in.group_id = next_group_id_r;
    grp_in.sigma2   = sigma2_r;
    for (int r = 0; r < MAX_RX; r++) begin
      for (int l = 0; l < MAX_LAYERS; l++) begin
        if (RX_W'(r) < job_r.desc.rx && LAYER_W'(l) < job_r.desc.layers) begin
          grp_in.h[r][l] = cplx16_t'(words[WORD_W*(IN_ANT*r+l)+:WORD_W]);
        end
      end
    end
    if (job_r.desc.irc) begin
      for (int i = 0; i < IN_ANT; i++) begin
        if (RX_W'(i) < job_r.desc.rx) begin
          grp_in.cov.diag[i] = cov_r[0][COV_W*i+:COV_W];
        end
      end
      // Off-diagonal (0,1) and (0,2) close the first beat, the rest fill the second
      grp_in.cov.off[0] = cplx_cov_t'(cov_r[0][128+:64]);
      grp_in.cov.off[1] = cplx_cov_t'(cov_r[0][192+:64]);
      grp_in.cov.off[2] = cplx_cov_t'(cov_r[1][0+:64]);
      grp_in.cov.off[3] = cplx_cov_t'(cov_r[1][64+:64]);
      grp_in.cov.off[4] = cplx_cov_t'(cov_r[1][128+:64]);
      grp_in.cov.off[5] = cplx_cov_t'(cov_r[1][192+:64]);
      if (job_r.desc.rx < RX_W'(2)) begin
        grp_in.cov.off[0] = '0;
      end
      if (job_r.desc.rx < RX_W'(3)) begin
        grp_in.cov.off[1] = '0;
        grp_in.cov.off[3] = '0;
      end
      if (job_r.desc.rx < RX_W'(4)) begin
        grp_in.cov.off[2] = '0;
        grp_in.cov.off[4] = '0;
        grp_in.cov.off[5] = '0;
      end
    end
  end

  tbr_ing_out u_out (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_stage_valid    (stage_load),
      .i_stage_two      (stage_two),
      .i_stage_erased   (stage_erased),
      .i_stage_job      (stage_job),
      .i_stage_index    (stage_index),
      .i_stage_grp_first(stage_grp_first),
      .i_stage_group_id (stage_group_id),
      .i_stage_exp      (stage_exp),
      .i_stage_data     (stage_data),
      .o_stage_room     (re_room),
      .i_grp_push       (grp_push),
      .i_grp            (grp_in),
      .o_grp_room       (grp_room),
      .o_grp_valid      (o_grp_valid),
      .i_grp_ready      (i_grp_ready),
      .o_grp            (o_grp),
      .o_re_valid       (o_re_valid),
      .i_re_ready       (i_re_ready),
      .o_re             (o_re),
      .o_rec_count      (o_rec_count),
      .o_rec_carrier    (o_rec_carrier),
      .i_abort          (i_abort)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // A carrier is cut from its abort until a job is claimed for a header
  // accepted after the abort. No RE of a cut carrier may be staged, so nothing
  // of a job begun at or before the abort is counted after it.
  logic [NUM_CARRIERS-1:0] chk_cut_r;
  logic [NUM_CARRIERS-1:0] chk_header_r;  // header accepted since the abort
  logic [NUM_CARRIERS-1:0] chk_header_now;

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      chk_header_now[c] = accept && is_header && live_car == CAR_IDX_W'(c);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_cut_r    <= '0;
      chk_header_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (i_abort[c]) begin
          chk_cut_r[c]    <= 1'b1;
          chk_header_r[c] <= 1'b0;
        end else begin
          if (chk_header_now[c]) begin
            chk_header_r[c] <= 1'b1;
          end
          if (pop_nxt[c] && (chk_header_r[c] || chk_header_now[c])) begin
            chk_cut_r[c] <= 1'b0;
          end
        end
      end
    end
  end

  a_busy_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {ST_HEADER, ST_CLOSE} |-> !o_s_tready);

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_assert
    a_pop_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop_nxt[c] |-> view[c].valid[0] && !i_abort[c]);
    a_abort_fence :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_load && stage_job.carrier == CAR_IDX_W'(c) |-> !i_abort[c] && !chk_cut_r[c]);
  end
`endif

endmodule
