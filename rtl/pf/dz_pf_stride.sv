// Multi-stream stride prefetcher trained on demand misses, one stream per 4 KiB page.
module dz_pf_stride #(
    parameter  dz_pkg::dz_cfg_t Cfg          = dz_pkg::DzL1Default,
    localparam int unsigned     Streams      = Cfg.pf_streams,
    localparam int unsigned     StreamBits   = dz_pkg::dz_log2(Cfg.pf_streams),
    localparam int unsigned     LineAddrBits = dz_pkg::dz_line_addr_bits(Cfg),
    localparam int unsigned     DegreeBits   = 4,
    localparam int unsigned     DistanceBits = 8
) (
    input logic clk_i,
    input logic rst_ni,
    // Control
    input logic enable_i,
    input logic [Streams-1:0] stream_enable_i,
    input logic [DegreeBits-1:0] degree_i,  // prefetches per confirmed miss, 0 stops issue
    input logic [DistanceBits-1:0] distance_i,  // strides ahead of the miss for the first one
    // Training
    input logic train_valid_i,
    input logic [LineAddrBits-1:0] train_line_i,
    // Requests to the main pipe
    output logic req_valid_o,
    input logic req_ready_i,
    output logic [LineAddrBits-1:0] req_line_o
);

  import dz_pkg::*;

  // GEOMETRY
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned PageLineBits = $clog2(PageBytes) - dz_offset_bits(Cfg);
  localparam int unsigned PageBits = LineAddrBits - PageLineBits;
  localparam int unsigned StrideBits = PageLineBits + 1;
  localparam int unsigned ConfidenceBits = 2;
  localparam logic [ConfidenceBits-1:0] ConfidenceMax = '1;

  typedef logic [PageBits-1:0] page_t;
  typedef logic [PageLineBits-1:0] offset_t;
  typedef logic signed [StrideBits-1:0] stride_t;

  // STREAM TABLE
  logic    [   Streams-1:0]                     valid_q;
  page_t   [   Streams-1:0]                     page_q;
  offset_t [   Streams-1:0]                     last_q;
  stride_t [   Streams-1:0]                     stride_q;
  logic    [   Streams-1:0][ConfidenceBits-1:0] confidence_q;
  logic    [StreamBits-1:0]                     victim_q;

  // STAGE 1: INPUT REGISTER
  logic                                         s1_valid_q;
  page_t                                        s1_page_q;
  offset_t                                      s1_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= train_valid_i && enable_i && (stream_enable_i != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (train_valid_i) begin
      s1_page_q   <= train_line_i[LineAddrBits-1:PageLineBits];
      s1_offset_q <= train_line_i[PageLineBits-1:0];
    end
  end

  // STAGE 2: STREAM MATCH
  // A page still in stages 3 and 4 is not in the table yet, so those stages are matched first.
  logic                     s2_valid_q;
  logic                     s2_hit_q;
  logic    [StreamBits-1:0] s2_stream_q;
  page_t                    s2_page_q;
  offset_t                  s2_offset_q;
  offset_t                  s2_last_q;

  logic                     s3_valid_q;
  logic                     s3_hit_q;
  logic    [StreamBits-1:0] s3_stream_q;
  page_t                    s3_page_q;
  offset_t                  s3_offset_q;
  stride_t                  s3_stride_q;

  logic    [   Streams-1:0] table_match;
  logic                     table_hit;
  logic    [StreamBits-1:0] table_stream;
  logic                     match_s2;
  logic                     match_s3;
  logic                     s1_hit;
  logic    [StreamBits-1:0] s1_stream;
  offset_t                  s1_last;

  for (genvar stream = 0; stream < Streams; stream++) begin : gen_match
    assign table_match[stream] = valid_q[stream] && stream_enable_i[stream]
                              && (page_q[stream] == s1_page_q);
  end

  assign table_hit = |table_match;

  dz_onehot_to_bin #(
      .N(Streams)
  ) u_table_stream (
      .onehot_i(table_match),
      .index_o (table_stream)
  );

  assign match_s2 = s2_valid_q && (s2_page_q == s1_page_q);
  assign match_s3 = s3_valid_q && (s3_page_q == s1_page_q);

  always_comb begin
    if (match_s2) begin
      s1_hit    = 1'b1;
      s1_stream = s2_stream_q;
      s1_last   = s2_offset_q;
    end else if (match_s3) begin
      s1_hit    = 1'b1;
      s1_stream = s3_stream_q;
      s1_last   = s3_offset_q;
    end else begin
      s1_hit    = table_hit;
      s1_stream = table_hit ? table_stream : victim_q;
      s1_last   = last_q[table_stream];
    end
  end

  // Replacement turns round the enabled streams
  logic [StreamBits-1:0] victim_next;
  always_comb begin
    victim_next = victim_q;
    for (int step = Streams; step >= 1; step--) begin
      logic [StreamBits:0] candidate;
      candidate = {1'b0, victim_q} + (StreamBits + 1)'(step);
      if (candidate >= (StreamBits + 1)'(Streams)) begin
        candidate = candidate - (StreamBits + 1)'(Streams);
      end
      if (stream_enable_i[candidate[StreamBits-1:0]]) begin
        victim_next = candidate[StreamBits-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      victim_q   <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q && !s1_hit) begin
        victim_q <= victim_next;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_hit_q    <= s1_hit;
      s2_stream_q <= s1_stream;
      s2_page_q   <= s1_page_q;
      s2_offset_q <= s1_offset_q;
      s2_last_q   <= s1_last;
    end
  end

  // STAGE 3: STRIDE SUBTRACT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_hit_q    <= s2_hit_q;
      s3_stream_q <= s2_stream_q;
      s3_page_q   <= s2_page_q;
      s3_offset_q <= s2_offset_q;
      s3_stride_q <= stride_t'({1'b0, s2_offset_q}) - stride_t'({1'b0, s2_last_q});
    end
  end

  // STAGE 4: CONFIDENCE AND TABLE WRITE
  logic s3_confirmed;
  logic s3_trigger;

  assign s3_confirmed = s3_hit_q && (s3_stride_q != '0) && (s3_stride_q == stride_q[s3_stream_q]);
  assign s3_trigger   = s3_valid_q && s3_confirmed;

  // A miss to the stream's last line again (several accesses to one line) leaves it unchanged
  logic s3_same_line;

  assign s3_same_line = s3_hit_q && (s3_stride_q == '0);

  for (genvar stream = 0; stream < Streams; stream++) begin : gen_stream
    logic write_here;
    assign write_here = s3_valid_q && !s3_same_line && (s3_stream_q == StreamBits'(stream));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[stream]      <= 1'b0;
        confidence_q[stream] <= '0;
      end else if (!enable_i || !stream_enable_i[stream]) begin
        valid_q[stream]      <= 1'b0;
        confidence_q[stream] <= '0;
      end else if (write_here) begin
        valid_q[stream] <= 1'b1;
        if (!s3_hit_q) begin
          confidence_q[stream] <= '0;
        end else if (s3_confirmed) begin
          if (confidence_q[stream] != ConfidenceMax) begin
            confidence_q[stream] <= confidence_q[stream] + 1'b1;
          end
        end else if (confidence_q[stream] != '0) begin
          confidence_q[stream] <= confidence_q[stream] - 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (write_here) begin
        page_q[stream] <= s3_page_q;
        last_q[stream] <= s3_offset_q;
        if (!s3_hit_q) begin
          stride_q[stream] <= '0;
        end else if (!s3_confirmed && (confidence_q[stream] <= 1)) begin
          stride_q[stream] <= s3_stride_q;
        end
      end
    end
  end

  // ISSUE
  // The job walks from the miss one stride a cycle and issues nothing for the first distance - 1
  // steps, which avoids a multiplier. A confirmed miss replaces the job unless a request is
  // waiting, so a presented request stays until it is taken.
  localparam int unsigned WalkBits = PageLineBits + 1;  // the top bit flags a walk off the page

  logic                     job_valid_q;
  page_t                    job_page_q;
  logic  [    WalkBits-1:0] job_offset_q;
  logic  [    WalkBits-1:0] job_stride_q;
  logic  [DistanceBits-1:0] job_skip_q;
  logic  [  DegreeBits-1:0] job_left_q;
  logic                     job_load;
  logic                     job_step;
  logic                     job_off_page;
  logic                     req_fire;

  assign job_off_page = job_offset_q[WalkBits-1];
  assign req_valid_o  = job_valid_q && (job_skip_q == '0) && !job_off_page;
  assign req_line_o   = {job_page_q, job_offset_q[PageLineBits-1:0]};
  assign req_fire     = req_valid_o && req_ready_i;
  assign job_load     = s3_trigger && (degree_i != '0) && !(req_valid_o && !req_ready_i);
  assign job_step     = job_valid_q && ((job_skip_q != '0) || req_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
    end else if (!enable_i) begin
      job_valid_q <= 1'b0;
    end else if (job_load) begin
      job_valid_q <= 1'b1;
    end else if (job_off_page || (req_fire && (job_left_q == DegreeBits'(1)))) begin
      job_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_load) begin
      job_page_q   <= s3_page_q;
      job_offset_q <= {1'b0, s3_offset_q} + WalkBits'(s3_stride_q);
      job_stride_q <= WalkBits'(s3_stride_q);
      job_skip_q   <= (distance_i == '0) ? '0 : distance_i - 1'b1;
      job_left_q   <= degree_i;
    end else if (job_step) begin
      job_offset_q <= job_offset_q + job_stride_q;
      if (job_skip_q != '0) begin
        job_skip_q <= job_skip_q - 1'b1;
      end else begin
        job_left_q <= job_left_q - 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (PageLineBits >= 2)
    else $fatal(1, "dz_pf_stride: a page must hold at least four lines");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_o && !req_ready_i && enable_i |=> req_valid_o && $stable(
      req_line_o
  ))
  else $error("dz_pf_stride: request changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(table_match))
  else $error("dz_pf_stride: two streams hold one page");
`endif

endmodule
