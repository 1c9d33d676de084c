module bht_link_align
  import bht_pkg::*;
#(
    parameter int unsigned Links = NumLinks,
    parameter int unsigned Stubs = StubsPerFrame,
    // read times follow the timer, so this only places the bound checker
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned Skew  = SkewBudget
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                       timer_align_period_start_i,
    input logic                       timer_align_window_i,
    input logic                       timer_align_read_i,
    input logic [$clog2(Stubs+2)-1:0] timer_align_read_index_i,
    input logic                       timer_align_flush_i,
    input logic                       timer_align_lock_i,
    input logic [          Links-1:0] reg_align_enable_i,

    output logic     [Links-1:0] align_rx_window_o,
    output logic     [Links-1:0] align_rx_drop_o,
    output logic     [Links-1:0] align_rx_pop_o,
    input  logic     [Links-1:0] rx_align_present_i,
    input  rx_word_t [Links-1:0] rx_align_word_i,

    output lane_slot_t   [Links/2-1:0] align_geom_lane_o,
    output logic                       align_sched_desc_valid_o,
    output event_desc_t                align_sched_desc_o,
    output align_count_t               align_reg_count_o,
    output logic                       align_upset_o
);

  localparam int unsigned Pairs = Links / 2;
  localparam int unsigned IndexWidth = $clog2(Stubs + 2);
  localparam int unsigned VoteWidth = $clog2(Links + 1);
  localparam logic [IndexWidth-1:0] HeaderIndex = '0;
  localparam logic [IndexWidth-1:0] TrailerIndex = IndexWidth'(Stubs + 1);
  localparam int unsigned ReadStages = LatAlignRead;

  typedef struct packed {
    logic valid;
    logic [IndexWidth-1:0] index;
  } read_t;

  typedef struct packed {
    logic ok;
    stub_word_t word;
  } hold_t;

  logic                                              window_s1;
  logic         [       Links-1:0]                   enable_q;
  read_t        [    ReadStages:1]                   read_q;
  read_t                                             read_in;

  logic                                              header_read;
  logic                                              stub_read;
  logic                                              trailer_read;
  logic                                              vote_stage;
  logic                                              count_stage;
  logic                                              select_stage;
  logic                                              check_stage;
  logic                                              desc_latch;
  logic                                              desc_next;
  logic                                              desc_out_q;

  link_status_e [       Links-1:0]                   status_q;
  link_status_e [       Links-1:0]                   status_d;
  logic         [       Links-1:0]                   active_q;
  logic         [       Links-1:0]                   active_d;
  logic         [       Links-1:0]                   misaligned_q;
  logic         [       Links-1:0]                   misaligned_set;
  logic         [       Links-1:0]                   timeout;
  logic         [       Links-1:0]                   pop;

  logic         [       Links-1:0]                   header_valid_q;
  logic         [       Links-1:0]                   link_id_ok_q;
  logic         [       Links-1:0][EventIdWidth-1:0] header_id_q;
  logic         [       Links-1:0]                   vote;
  logic         [       Links-1:0][       Links-1:0] match_q;
  logic         [   VoteWidth-1:0]                   voters_q;
  logic         [       Links-1:0][   VoteWidth-1:0] agree_q;

  logic         [       Links-1:0]                   majority;
  logic         [EventIdWidth-1:0]                   majority_id;
  logic         [EventIdWidth-1:0]                   lowest_id;
  logic         [EventIdWidth-1:0]                   expected_id;
  logic         [EventIdWidth-1:0]                   event_id_d;
  logic                                              resync_d;
  logic         [EventIdWidth-1:0]                   event_id_q;
  logic                                              resync_q;
  logic                                              first_q;
  logic         [       Links-1:0]                   missing_drop;

  hold_t        [       Links-1:0]                   hold_s3;
  hold_t        [       Links-1:0]                   hold_s5;
  lane_slot_t   [       Pairs-1:0]                   lane_q;

  event_desc_t                                       desc_q;
  align_count_t                                      count_q;

  function automatic logic [Links-1:0] is_header_word(rx_word_t [Links-1:0] words);
    logic [Links-1:0] header;
    for (int link = 0; link < Links; link++) header[link] = words[link].is_header;
    return header;
  endfunction

  function automatic logic [VoteWidth-1:0] count_ones(logic [Links-1:0] bits);
    logic [VoteWidth-1:0] sum;
    sum = '0;
    for (int i = 0; i < Links; i++) sum += VoteWidth'(bits[i]);
    return sum;
  endfunction

  // link enable of the event in its window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= '0;
    end else if (timer_align_period_start_i) begin
      enable_q <= reg_align_enable_i;
    end
  end

  // receivers see the timer one cycle late, with their registered words
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_s1 <= 1'b0;
    end else begin
      window_s1 <= timer_align_window_i & ~timer_align_flush_i;
    end
  end

  // the flush closes the window in its own cycle too, so a header registered then
  // is dropped with the events in flight
  assign align_rx_window_o = enable_q & {Links{window_s1 & ~timer_align_flush_i}};

  // read pipeline, stage 2 sees every word that reached the pins by the read time
  assign read_in = '{valid: timer_align_read_i, index: timer_align_read_index_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else if (timer_align_flush_i) begin
      read_q <= '0;
    end else begin
      read_q <= {read_q[ReadStages-1:1], read_in};
    end
  end

  assign header_read = read_q[2].valid && read_q[2].index == HeaderIndex;
  assign stub_read = read_q[2].valid && read_q[2].index != HeaderIndex &&
      read_q[2].index != TrailerIndex;
  assign trailer_read = read_q[2].valid && read_q[2].index == TrailerIndex;
  assign vote_stage = read_q[3].valid && read_q[3].index == HeaderIndex;
  assign count_stage = read_q[4].valid && read_q[4].index == HeaderIndex;
  assign select_stage = read_q[5].valid && read_q[5].index == HeaderIndex;
  assign check_stage = read_q[6].valid && read_q[6].index == HeaderIndex;
  assign desc_latch = read_q[3].valid && read_q[3].index == TrailerIndex;
  assign desc_next = read_q[5].valid && read_q[5].index == TrailerIndex && !timer_align_flush_i;

  // header fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_valid_q <= '0;
    end else if (header_read) begin
      for (int link = 0; link < Links; link++) begin
        header_valid_q[link] <= enable_q[link] && rx_align_present_i[link] &&
            rx_align_word_i[link].is_header;
      end
    end
  end

  for (genvar link = 0; link < Links; link++) begin : g_header
    // only the link and event id fields matter here
    /* verilator lint_off UNUSEDSIGNAL */
    header_word_t header;
    /* verilator lint_on UNUSEDSIGNAL */
    assign header = header_word_t'(rx_align_word_i[link].data);

    always_ff @(posedge clk_i) begin
      if (header_read) begin
        header_id_q[link]  <= header.event_id;
        link_id_ok_q[link] <= header.link_id == LinkIdWidth'(link);
      end
    end
  end

  assign vote = header_valid_q & link_id_ok_q;

  // majority event id
  always_ff @(posedge clk_i) begin
    if (vote_stage) begin
      for (int i = 0; i < Links; i++) begin
        for (int j = 0; j < Links; j++) begin
          match_q[i][j] <= vote[i] && vote[j] && header_id_q[i] == header_id_q[j];
        end
      end
      voters_q <= count_ones(vote);
    end
    if (count_stage) begin
      for (int i = 0; i < Links; i++) agree_q[i] <= count_ones(match_q[i]);
    end
  end

  always_comb begin
    majority_id = '0;
    lowest_id   = '0;
    for (int i = Links - 1; i >= 0; i--) begin
      majority[i] = {agree_q[i], 1'b0} > {1'b0, voters_q};
      if (majority[i]) majority_id |= header_id_q[i];
      if (vote[i]) lowest_id = header_id_q[i];
    end
    expected_id = event_id_q + 1'b1;
    resync_d = 1'b0;
    if (|majority) begin
      event_id_d = majority_id;
      resync_d   = !first_q && majority_id != expected_id;
    end else if (first_q) begin
      event_id_d = lowest_id;
    end else begin
      event_id_d = expected_id;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resync_q <= 1'b0;
    end else if (!timer_align_lock_i && select_stage) begin
      resync_q <= resync_d;
    end
  end

  // the expected event ID and the first-event flag outlive the event, so they
  // are held in three copies
  logic [1:0] upset;

  bht_tmr_reg #(
      .Width(EventIdWidth)
  ) u_tmr_event_id (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (!timer_align_lock_i && select_stage),
      .d_i    (event_id_d),
      .q_o    (event_id_q),
      .upset_o(upset[0])
  );

  bht_tmr_reg #(
      .ResetValue(1'b1)
  ) u_tmr_first (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (timer_align_lock_i || select_stage),
      .d_i    (timer_align_lock_i),
      .q_o    (first_q),
      .upset_o(upset[1])
  );

  assign align_upset_o = |upset;

  // link status in read order. A misaligned header overrides a fault in slots 1 and 2,
  // which are read before the event id is known.
  always_comb begin
    status_d = status_q;
    active_d = active_q;
    pop = '0;
    timeout = '0;
    misaligned_set = '0;
    for (int link = 0; link < Links; link++) begin
      if (header_read) begin
        if (!enable_q[link]) begin
          status_d[link] = LinkDisabled;
          active_d[link] = 1'b0;
        end else if (rx_align_present_i[link] && rx_align_word_i[link].is_header) begin
          status_d[link] = LinkGood;
          active_d[link] = 1'b1;
          pop[link] = 1'b1;
        end else begin
          status_d[link] = LinkMissing;
          active_d[link] = 1'b0;
        end
      end else if ((stub_read || trailer_read) && active_q[link]) begin
        if (!rx_align_present_i[link]) begin
          status_d[link] = LinkTimeout;
          active_d[link] = 1'b0;
          timeout[link]  = 1'b1;
        end else begin
          pop[link] = 1'b1;
          if (stub_read) begin
            if (rx_align_word_i[link].ctrl) begin
              status_d[link] = LinkFraming;
              active_d[link] = 1'b0;
            end
          end else begin
            active_d[link] = 1'b0;
            if (!rx_align_word_i[link].is_trailer) begin
              status_d[link] = LinkFraming;
            end else if (!rx_align_word_i[link].crc_ok) begin
              status_d[link] = LinkCrcError;
            end
          end
        end
      end
      if (check_stage && header_valid_q[link] &&
          (!link_id_ok_q[link] || header_id_q[link] != event_id_q)) begin
        status_d[link] = LinkMisaligned;
        active_d[link] = 1'b0;
        misaligned_set[link] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= {Links{LinkDisabled}};
      active_q <= '0;
      misaligned_q <= '0;
    end else if (timer_align_flush_i) begin
      active_q <= '0;
      misaligned_q <= '0;
    end else begin
      status_q <= status_d;
      active_q <= active_d;
      if (header_read) begin
        misaligned_q <= '0;
      end else begin
        misaligned_q <= misaligned_q | misaligned_set;
      end
    end
  end

  // An enabled link without a header at the head of its buffer at the header
  // read is flushed, so that a buffer thrown out of step by an upset realigns
  // at the next header. Without an upset such a buffer is empty.
  assign missing_drop = {Links{header_read}} & enable_q & ~(rx_align_present_i & is_header_word(
      rx_align_word_i
  ));

  assign align_rx_pop_o = pop;
  assign align_rx_drop_o = timeout | misaligned_set | missing_drop | {Links{timer_align_flush_i}};

  // lanes, each read word held twice for two cycles, then links 2p and 2p + 1 in turn
  always_ff @(posedge clk_i) begin
    if (read_q[2].valid) begin
      for (int link = 0; link < Links; link++) begin
        hold_s3[link].ok <= stub_read && active_q[link] && rx_align_present_i[link] &&
            !rx_align_word_i[link].ctrl;
        hold_s3[link].word <= stub_word_t'(rx_align_word_i[link].data);
      end
    end
    if (read_q[4].valid) begin
      hold_s5 <= hold_s3;
    end
  end

  // frame word k carries stub slot k - 1
  function automatic lane_slot_t lane_of(hold_t hold, logic [LinkIdWidth-1:0] link,
                                         logic [IndexWidth-1:0] word_index, logic misaligned);
    lane_slot_t lane;
    lane.slot  = 1'b1;
    lane.valid = hold.ok && hold.word.valid && !misaligned;
    lane.link  = link;
    lane.index = SlotIndexWidth'(word_index - 1'b1);
    lane.word  = hold.word;
    return lane;
  endfunction

  // The lanes address the geometry tables, so they are reset only at an edge and
  // the table address never moves between edges.
  // verilator lint_off SYNCASYNCNET
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lane_q <= '0;
    end else if (timer_align_flush_i) begin
      lane_q <= '0;
    end else begin
      for (int pair = 0; pair < Pairs; pair++) begin
        if (read_q[5].valid && read_q[5].index != HeaderIndex &&
            read_q[5].index != TrailerIndex) begin
          lane_q[pair] <= lane_of(hold_s5[2*pair], LinkIdWidth'(2 * pair), read_q[5].index,
                                  misaligned_q[2*pair]);
        end else if (read_q[6].valid && read_q[6].index != HeaderIndex &&
            read_q[6].index != TrailerIndex) begin
          lane_q[pair] <= lane_of(hold_s5[2*pair+1], LinkIdWidth'(2 * pair + 1), read_q[6].index,
                                  misaligned_q[2*pair+1]);
        end else begin
          lane_q[pair] <= '0;
        end
      end
    end
  end
  // verilator lint_on SYNCASYNCNET

  assign align_geom_lane_o = lane_q;

  // event descriptor and counter increments
  always_ff @(posedge clk_i) begin
    if (desc_latch) begin
      desc_q.event_id <= event_id_q;
      desc_q.resync   <= resync_q;
      for (int link = 0; link < NumLinks; link++) begin
        desc_q.link_status[link] <= (link < Links) ? status_q[link] : LinkDisabled;
      end
    end
  end

  // descriptor valid and counter increments, registered from the stage before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_out_q <= 1'b0;
      count_q <= '0;
    end else begin
      desc_out_q <= desc_next;
      count_q <= '0;
      if (desc_next) begin
        count_q.event_done <= 1'b1;
        count_q.resync <= desc_q.resync;
        for (int link = 0; link < Links; link++) begin
          for (int kind = 0; kind < NumErrorKinds; kind++) begin
            count_q.link_error[link][kind] <= desc_q.link_status[link] == link_status_e'(kind + 1);
          end
        end
      end
    end
  end

  assign align_sched_desc_valid_o = desc_out_q;
  assign align_sched_desc_o = desc_q;

  always_comb begin
    align_reg_count_o = count_q;
    align_reg_count_o.lock = timer_align_lock_i;
  end

endmodule
