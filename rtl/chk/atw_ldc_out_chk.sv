// Bound checker for the output unit's pixel input, frame end, video stream and pointer clears.
module atw_ldc_out_chk #(
    parameter int POINTER_W = 7
) (
    input logic        clk,
    input logic        fifo_rst_n,
    input logic        flush,
    input logic        pixel_valid,
    input logic        pixel_ready,
    input logic [23:0] pixel_data,
    input logic        pixel_sof,
    input logic        pixel_eol,
    input logic        pixel_eof,
    input logic        out_frame_end,
    input logic        write_taken,
    input logic        display_clk,
    input logic        display_rst_n,
    input logic        display_fifo_rst_n,
    input logic        display_vsync,
    input logic        m_axis_video_tvalid,
    input logic        m_axis_video_tready,
    input logic [23:0] m_axis_video_tdata,
    input logic        m_axis_video_tuser,
    input logic        m_axis_video_tlast,
    input logic        head_valid,
    input logic        head_ready,
    input logic        head_sof,
    input logic        head_load,
    input logic        discarding,

    // FIFO pointers that cross
    input logic [POINTER_W-1:0] write_gray,
    input logic [POINTER_W-1:0] read_gray
);

  logic pixel_taken;
  logic [26:0] pixel_beat;
  logic [25:0] video_beat;

  assign pixel_taken = pixel_valid && pixel_ready;
  assign pixel_beat  = {pixel_eof, pixel_eol, pixel_sof, pixel_data};
  assign video_beat  = {m_axis_video_tlast, m_axis_video_tuser, m_axis_video_tdata};

  // PREVIOUS CYCLE
  // Copies of the last sample in each domain
  logic        fifo_rst_n_reg;
  logic        pixel_wait_reg;
  logic [26:0] pixel_beat_reg;
  logic        eof_written_reg;
  logic        video_wait_reg;
  logic [25:0] video_beat_reg;

  always_ff @(posedge clk) begin
    fifo_rst_n_reg <= fifo_rst_n;
    pixel_beat_reg <= pixel_beat;
    if (!fifo_rst_n) begin
      pixel_wait_reg  <= 1'b0;
      eof_written_reg <= 1'b0;
    end else begin
      pixel_wait_reg  <= pixel_valid && !pixel_ready;
      eof_written_reg <= write_taken && pixel_eof;
    end
  end

  always_ff @(posedge display_clk) begin
    video_beat_reg <= video_beat;
    if (!display_rst_n) begin
      video_wait_reg <= 1'b0;
    end else begin
      video_wait_reg <= m_axis_video_tvalid && !m_axis_video_tready;
    end
  end

  // WRITE SIDE RESET
  a_no_pixel_in_reset :
  assert property (@(posedge clk) !fifo_rst_n |-> !pixel_ready)
  else $error("atw_ldc_out: pixel_ready high in reset");

  // PIXEL INPUT
  a_pixel_held :
  assert property (@(posedge clk) disable iff (!fifo_rst_n) pixel_wait_reg |->
      pixel_valid && pixel_beat == pixel_beat_reg)
  else $error("atw_ldc_out: pixel dropped or changed before pixel_ready");

  a_flush_takes_pixels :
  assert property (@(posedge clk) disable iff (!fifo_rst_n) flush |-> pixel_ready && !write_taken)
  else $error("atw_ldc_out: pixel held or written under flush");

  a_written_when_taken :
  assert property (@(posedge clk) disable iff (!fifo_rst_n) pixel_taken && !flush |-> write_taken)
  else $error("atw_ldc_out: pixel taken but not written");

  a_frame_end_on_eof_write :
  assert property (@(posedge clk) disable iff (!fifo_rst_n) fifo_rst_n_reg |->
      out_frame_end == eof_written_reg)
  else $error("atw_ldc_out: out_frame_end not on the write of the eof pixel");

  // VIDEO STREAM
  a_tvalid_low_in_reset :
  assert property (@(posedge display_clk) !display_rst_n |-> !m_axis_video_tvalid)
  else $error("atw_ldc_out: TVALID high in reset");

  // Only display_rst_n may withdraw a beat. A reset of the read end alone, which rst_n brings,
  // must let the beat complete.
  a_video_held :
  assert property (@(posedge display_clk) disable iff (!display_rst_n) video_wait_reg |->
      m_axis_video_tvalid && video_beat == video_beat_reg)
  else $error("atw_ldc_out: beat dropped or changed before TREADY");

  a_no_load_in_fifo_reset :
  assert property (@(posedge display_clk) !display_fifo_rst_n |-> !head_load)
  else $error("atw_ldc_out: beat loaded with the FIFO's read end in reset");

  // DISCARD TO START OF FRAME
  a_discard_presents_sof :
  assert property (@(posedge display_clk) disable iff (!display_rst_n) head_load && discarding |->
      head_sof)
  else $error("atw_ldc_out: entry presented in discard mode without sof");

  a_discard_pops :
  assert property (@(posedge display_clk) disable iff (!display_rst_n) discarding && head_valid &&
      !head_sof |-> head_ready && !head_load)
  else $error("atw_ldc_out: entry without sof kept in discard mode");

  a_discard_held_after_vsync :
  assert property (@(posedge display_clk) disable iff (!display_rst_n) display_vsync && !head_load
      |=> discarding)
  else $error("atw_ldc_out: discard mode not entered at display_vsync");

  a_discard_ends_at_sof :
  assert property (@(posedge display_clk) disable iff (!display_rst_n) head_load |=>
      discarding == display_vsync)
  else $error("atw_ldc_out: discard mode kept after the sof entry was presented");

  // POINTER JUMPS
  // A pointer that moves in reset jumps rather than steps, so the first edge of the other end
  // after it must find that end in reset, whose synchronizers then drop whatever they held.
  // Each domain numbers its edges. A jump is found one edge late from the last copy and
  // remembered by the number of its edge, and the jump at the last edge is found from the copy
  // alone, so the other end can tell whether a jump came since its own last edge.
  /* verilator lint_off PROCASSINIT */
  int unsigned clk_edges_reg = 0;
  int unsigned clk_edges_seen_reg = 0;  // clk edges before the last display edge
  int unsigned write_jump_edge_reg = 0;
  logic write_held_reg = 1'b0;
  int unsigned display_edges_reg = 0;
  int unsigned display_edges_seen_reg = 0;  // display edges before the last clk edge
  int unsigned read_jump_edge_reg = 0;
  logic read_held_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic [POINTER_W-1:0] write_gray_prev_reg;
  logic [POINTER_W-1:0] read_gray_prev_reg;
  logic display_fifo_rst_n_reg;
  logic write_jump_last;  // at the last clk edge
  logic read_jump_last;  // at the last display edge

  assign write_jump_last = write_held_reg && write_gray != write_gray_prev_reg;
  assign read_jump_last  = read_held_reg && read_gray != read_gray_prev_reg;

  always_ff @(posedge clk) begin
    clk_edges_reg          <= clk_edges_reg + 1;
    display_edges_seen_reg <= display_edges_reg;
    write_gray_prev_reg    <= write_gray;
    write_held_reg         <= !fifo_rst_n;
    if (write_jump_last) begin
      write_jump_edge_reg <= clk_edges_reg;
    end
  end

  always_ff @(posedge display_clk) begin
    display_edges_reg      <= display_edges_reg + 1;
    clk_edges_seen_reg     <= clk_edges_reg;
    read_gray_prev_reg     <= read_gray;
    read_held_reg          <= !display_fifo_rst_n;
    display_fifo_rst_n_reg <= display_fifo_rst_n;
    if (read_jump_last) begin
      read_jump_edge_reg <= display_edges_reg;
    end
  end

  a_write_jump_unseen :
  assert property (@(posedge display_clk) display_fifo_rst_n |->
      write_jump_edge_reg <= clk_edges_seen_reg &&
      !(write_jump_last && clk_edges_reg > clk_edges_seen_reg))
  else $error("atw_ldc_out: read end out of reset at the first edge after a write pointer jump");

  a_read_jump_unseen :
  assert property (@(posedge clk) fifo_rst_n |->
      read_jump_edge_reg <= display_edges_seen_reg &&
      !(read_jump_last && display_edges_reg > display_edges_seen_reg))
  else $error("atw_ldc_out: write end out of reset at the first edge after a read pointer jump");

  // Each end leaves reset with its pointer at zero, so both start from an empty FIFO.
  a_write_pointer_zero_at_release :
  assert property (@(posedge clk) fifo_rst_n && !fifo_rst_n_reg |-> write_gray == '0)
  else $error("atw_ldc_out: write end left reset with its pointer at %0h", write_gray);

  a_read_pointer_zero_at_release :
  assert property (@(posedge display_clk) display_fifo_rst_n && !display_fifo_rst_n_reg |->
      read_gray == '0)
  else $error("atw_ldc_out: read end left reset with its pointer at %0h", read_gray);

  // COVERAGE
  c_vsync_with_beat_held :
  cover property (@(posedge display_clk) disable iff (!display_rst_n) display_vsync &&
      m_axis_video_tvalid && !m_axis_video_tready);

  c_entry_discarded :
  cover property (@(posedge display_clk) disable iff (!display_rst_n) discarding && head_valid &&
      !head_sof);

  c_pixel_dropped_in_flush :
  cover property (@(posedge clk) disable iff (!fifo_rst_n) flush && pixel_valid);

  c_write_pointer_jump :
  cover property (@(posedge clk) write_jump_last);

  c_read_pointer_jump :
  cover property (@(posedge display_clk) read_jump_last);

  c_beat_held_in_fifo_reset :
  cover property (@(posedge display_clk) disable iff (!display_rst_n) !display_fifo_rst_n &&
      m_axis_video_tvalid && !m_axis_video_tready);

endmodule

bind atw_ldc_out atw_ldc_out_chk #(
    .POINTER_W($clog2(DEPTH) + 1)
) u_atw_ldc_out_chk (
    .clk                (clk),
    .fifo_rst_n         (fifo_rst_n),
    .flush              (flush),
    .pixel_valid        (pixel_valid),
    .pixel_ready        (pixel_ready),
    .pixel_data         (pixel_data),
    .pixel_sof          (pixel_sof),
    .pixel_eol          (pixel_eol),
    .pixel_eof          (pixel_eof),
    .out_frame_end      (out_frame_end),
    .write_taken        (write_taken),
    .display_clk        (display_clk),
    .display_rst_n      (display_rst_n),
    .display_fifo_rst_n (display_fifo_rst_n),
    .display_vsync      (display_vsync),
    .m_axis_video_tvalid(m_axis_video_tvalid),
    .m_axis_video_tready(m_axis_video_tready),
    .m_axis_video_tdata (m_axis_video_tdata),
    .m_axis_video_tuser (m_axis_video_tuser),
    .m_axis_video_tlast (m_axis_video_tlast),
    .head_valid         (head_valid),
    .head_ready         (head_ready),
    .head_sof           (head_sof),
    .head_load          (head_load),
    .discarding         (discarding),
    .write_gray         (u_fifo.write_gray_reg),
    .read_gray          (u_fifo.read_gray_reg)
);
