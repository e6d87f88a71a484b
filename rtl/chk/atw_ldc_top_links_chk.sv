// Bound checker for the handshakes between the lens corrector's units.
`include "atw_ldc_defines.vh"

module atw_ldc_top_links_chk #(
    parameter int MAX_READ_BURSTS = 32,
    parameter int POINTER_W       = 7
) (
    input logic clk,
    input logic rst_n,
    input logic unit_rst_n,
    input logic clk_pair_rst_n,
    input logic flush,

    // Reset bridge
    input logic display_clk,
    input logic display_rst_n,
    input logic display_pair_rst_n,
    input logic clk_request,
    input logic clk_request_seen,
    input logic clk_request_ack,
    input logic clk_returning,
    input logic display_request,
    input logic display_request_seen,
    input logic display_request_ack,
    input logic display_returning,

    // What the crossing ends send across
    input logic [POINTER_W-1:0] write_gray,
    input logic [POINTER_W-1:0] read_gray,
    input logic                 toggle,

    // Scan
    input logic                        scan_valid,
    input logic                        scan_ready,
    input logic [`ATW_LDC_COORD_W-1:0] scan_x,
    input logic [`ATW_LDC_COORD_W-1:0] scan_y,
    input logic                        scan_sof,
    input logic                        scan_eol,
    input logic                        scan_eof,

    // Mesh requests
    input logic                             mesh_req_valid,
    input logic                             mesh_req_ready,
    input logic [  `ATW_LDC_MESH_ROW_W-1:0] mesh_req_row,
    input logic [`ATW_LDC_MESH_BURST_W-1:0] mesh_req_burst,

    // Source coordinates
    input logic                                        coord_valid,
    input logic                                        coord_ready,
    input logic [`ATW_LDC_CHANNELS*`ATW_LDC_POS_W-1:0] coord_u,
    input logic [`ATW_LDC_CHANNELS*`ATW_LDC_POS_W-1:0] coord_v,
    input logic                                        coord_sof,
    input logic                                        coord_eol,
    input logic                                        coord_eof,
    input logic                                        coord_poison,

    // Line fill requests
    input logic                               fill_req_valid,
    input logic                               fill_req_ready,
    input logic [$clog2(MAX_READ_BURSTS)-1:0] fill_req_id,
    input logic [    `ATW_LDC_LINE_ROW_W-1:0] fill_req_row,
    input logic [ `ATW_LDC_LINE_COLUMN_W-1:0] fill_req_column,

    // Texel entries
    input logic                                         texel_valid,
    input logic                                         texel_ready,
    input logic [`ATW_LDC_CHANNELS*`ATW_LDC_QUAD_W-1:0] texel_quad,
    input logic [`ATW_LDC_CHANNELS*`ATW_LDC_FRAC_W-1:0] texel_fx,
    input logic [`ATW_LDC_CHANNELS*`ATW_LDC_FRAC_W-1:0] texel_fy,
    input logic [                `ATW_LDC_CHANNELS-1:0] texel_channels,
    input logic [                `ATW_LDC_CHANNELS-1:0] texel_inside,
    input logic                                         texel_poison,
    input logic                                         texel_last,
    input logic                                         texel_sof,
    input logic                                         texel_eol,
    input logic                                         texel_eof,

    // Pixels
    input logic                      pixel_valid,
    input logic                      pixel_ready,
    input logic [`ATW_LDC_RGB_W-1:0] pixel_data,
    input logic                      pixel_sof,
    input logic                      pixel_eol,
    input logic                      pixel_eof
);

  // RESET HANDSHAKE
  // A request rises in reset once the last handshake has returned and its acknowledge is low,
  // stays up until its acknowledge is back and the reset is over, and never rises while an
  // acknowledge is up.
  a_clk_request_on_reset :
  assert property (@(posedge clk) !rst_n && !clk_request_ack && !clk_returning |=> clk_request)
  else $error("atw_ldc_top: rst_n not passed to the display side");

  a_clk_request_held :
  assert property (@(posedge clk) clk_request && !(rst_n && clk_request_ack) |=> clk_request)
  else $error("atw_ldc_top: clk request dropped before its acknowledge");

  a_clk_request_after_ack :
  assert property (@(posedge clk) !clk_request && clk_request_ack |=> !clk_request)
  else $error("atw_ldc_top: clk request raised while the last acknowledge was up");

  a_display_request_on_reset :
  assert property (@(posedge display_clk) !display_rst_n && !display_request_ack &&
      !display_returning |=> display_request)
  else $error("atw_ldc_top: display_rst_n not passed to the clk side");

  a_display_request_held :
  assert property (@(posedge display_clk) display_request &&
      !(display_rst_n && display_request_ack) |=> display_request)
  else $error("atw_ldc_top: display request dropped before its acknowledge");

  a_display_request_after_ack :
  assert property (@(posedge display_clk) !display_request && display_request_ack |=>
      !display_request)
  else $error("atw_ldc_top: display request raised while the last acknowledge was up");

  // A side is held while the other side's request is seen.
  a_clk_held_for_display :
  assert property (@(posedge clk) !rst_n || display_request_seen |-> !clk_pair_rst_n)
  else $error("atw_ldc_top: clk side out of reset with the display request seen");

  a_display_held_for_clk :
  assert property (@(posedge display_clk) !display_rst_n || clk_request_seen |->
      !display_pair_rst_n)
  else $error("atw_ldc_top: display side out of reset with the clk request seen");

  // After its own reset a side stays in reset until, out of reset, its request has met its
  // acknowledge and the acknowledge has fallen again.
  typedef enum logic [1:0] {
    HANDSHAKE_WAIT_ACK,
    HANDSHAKE_WAIT_FALL,
    HANDSHAKE_DONE
  } handshake_e;

  handshake_e clk_handshake_reg;
  handshake_e display_handshake_reg;
  logic       clk_reset_pending_reg;  // rst_n since the clk side last left reset
  logic       display_reset_pending_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clk_handshake_reg     <= HANDSHAKE_WAIT_ACK;
      clk_reset_pending_reg <= 1'b1;
    end else begin
      if (clk_handshake_reg == HANDSHAKE_WAIT_ACK && clk_request && clk_request_ack) begin
        clk_handshake_reg <= HANDSHAKE_WAIT_FALL;
      end else if (clk_handshake_reg == HANDSHAKE_WAIT_FALL && !clk_request_ack) begin
        clk_handshake_reg <= HANDSHAKE_DONE;
      end
      if (clk_pair_rst_n) begin
        clk_reset_pending_reg <= 1'b0;
      end
    end
  end

  always_ff @(posedge display_clk) begin
    if (!display_rst_n) begin
      display_handshake_reg     <= HANDSHAKE_WAIT_ACK;
      display_reset_pending_reg <= 1'b1;
    end else begin
      if (display_handshake_reg == HANDSHAKE_WAIT_ACK && display_request &&
          display_request_ack) begin
        display_handshake_reg <= HANDSHAKE_WAIT_FALL;
      end else if (display_handshake_reg == HANDSHAKE_WAIT_FALL && !display_request_ack) begin
        display_handshake_reg <= HANDSHAKE_DONE;
      end
      if (display_pair_rst_n) begin
        display_reset_pending_reg <= 1'b0;
      end
    end
  end

  a_clk_held_until_ack_falls :
  assert property (@(posedge clk) clk_reset_pending_reg && clk_pair_rst_n |->
      clk_handshake_reg == HANDSHAKE_DONE)
  else $error("atw_ldc_top: clk side left reset before its handshake ended");

  a_display_held_until_ack_falls :
  assert property (@(posedge display_clk) display_reset_pending_reg && display_pair_rst_n |->
      display_handshake_reg == HANDSHAKE_DONE)
  else $error("atw_ldc_top: display side left reset before its handshake ended");

  // BOTH ENDS IN RESET TOGETHER
  // Each side samples the other's paired reset on its own edges. A side may leave reset only
  // once it has seen the other side in reset since it entered its own.
  logic clk_pair_rst_n_reg;
  logic display_pair_rst_n_reg;
  logic display_reset_seen_reg;  // in clk, during the clk side's reset
  logic clk_reset_seen_reg;  // in display_clk, during the display side's reset

  always_ff @(posedge clk) begin
    clk_pair_rst_n_reg <= clk_pair_rst_n;
    if (clk_pair_rst_n) begin
      display_reset_seen_reg <= 1'b0;
    end else if (!display_pair_rst_n) begin
      display_reset_seen_reg <= 1'b1;
    end
  end

  always_ff @(posedge display_clk) begin
    display_pair_rst_n_reg <= display_pair_rst_n;
    if (display_pair_rst_n) begin
      clk_reset_seen_reg <= 1'b0;
    end else if (!clk_pair_rst_n) begin
      clk_reset_seen_reg <= 1'b1;
    end
  end

  a_clk_released_after_display_reset :
  assert property (@(posedge clk) clk_pair_rst_n && !clk_pair_rst_n_reg |-> display_reset_seen_reg)
  else $error("atw_ldc_top: clk side left reset with no display reset since it entered");

  a_display_released_after_clk_reset :
  assert property (@(posedge display_clk) display_pair_rst_n && !display_pair_rst_n_reg |->
      clk_reset_seen_reg)
  else $error("atw_ldc_top: display side left reset with no clk reset since it entered");

  // FREEZE
  // From the first edge of its reset until its request is acknowledged, an end keeps the
  // pointer and toggle it sends across. It may clear them earlier only while it sees the other
  // side's request, whose end then holds its synchronizers in reset already.
  a_clk_end_frozen :
  assert property (@(posedge clk) !clk_pair_rst_n && !(clk_request && clk_request_ack) &&
      !display_request_seen |=> $stable(
      write_gray
  ))
  else $error("atw_ldc_top: write pointer moved in reset before the acknowledge");

  a_display_end_frozen :
  assert property (@(posedge display_clk) !display_pair_rst_n &&
      !(display_request && display_request_ack) && !clk_request_seen |=> $stable(
      {read_gray, toggle}
  ))
  else $error("atw_ldc_top: read pointer or vsync toggle moved in reset before the acknowledge");

  c_clk_end_frozen_with_entries :
  cover property (@(posedge clk) !rst_n && !clk_request_ack && write_gray != '0);

  c_display_end_frozen_with_toggle :
  cover property (@(posedge display_clk) !display_rst_n && !display_request_ack && toggle);

  // HELD PAYLOADS
  // A flush may drop what is presented, so it turns the checks off.
  a_scan_held :
  assert property (@(posedge clk) disable iff (!unit_rst_n || flush) scan_valid && !scan_ready |=>
      scan_valid && $stable(
      {scan_x, scan_y, scan_sof, scan_eol, scan_eof}
  ))
  else $error("atw_ldc_top: scan dropped or changed before scan_ready");

  a_mesh_req_held :
  assert property (@(posedge clk) disable iff (!unit_rst_n || flush) mesh_req_valid && !mesh_req_ready |=>
      mesh_req_valid && $stable(
      {mesh_req_row, mesh_req_burst}
  ))
  else $error("atw_ldc_top: mesh request dropped or changed before mesh_req_ready");

  a_coord_held :
  assert property (@(posedge clk) disable iff (!unit_rst_n || flush) coord_valid && !coord_ready |=>
      coord_valid && $stable(
      {coord_u, coord_v, coord_sof, coord_eol, coord_eof, coord_poison}
  ))
  else $error("atw_ldc_top: coordinates dropped or changed before coord_ready");

  a_fill_req_held :
  assert property (@(posedge clk) disable iff (!unit_rst_n || flush) fill_req_valid && !fill_req_ready |=>
      fill_req_valid && $stable(
      {fill_req_id, fill_req_row, fill_req_column}
  ))
  else $error("atw_ldc_top: fill request dropped or changed before fill_req_ready");

  a_texel_held :
  assert property (@(posedge clk) disable iff (!unit_rst_n || flush) texel_valid && !texel_ready |=>
      texel_valid && $stable(
      {
        texel_quad,
        texel_fx,
        texel_fy,
        texel_channels,
        texel_inside,
        texel_poison,
        texel_last,
        texel_sof,
        texel_eol,
        texel_eof
      }
  ))
  else $error("atw_ldc_top: texel entry dropped or changed before texel_ready");

  a_pixel_held :
  assert property (@(posedge clk) disable iff (!unit_rst_n || !clk_pair_rst_n || flush) pixel_valid
      && !pixel_ready |=> pixel_valid && $stable(
      {pixel_data, pixel_sof, pixel_eol, pixel_eof}
  ))
  else $error("atw_ldc_top: pixel dropped or changed before pixel_ready");

  // ENTRIES OF ONE PIXEL
  // The channel sets of a pixel's entries are disjoint and together cover R, G and B.
  logic [`ATW_LDC_CHANNELS-1:0] channels_seen_reg;
  logic                         texel_fire;

  assign texel_fire = texel_valid && texel_ready;

  always_ff @(posedge clk) begin
    if (!unit_rst_n || flush) channels_seen_reg <= '0;
    else if (texel_fire) channels_seen_reg <= texel_last ? '0 : channels_seen_reg | texel_channels;
  end

  a_texel_channels_disjoint :
  assert property (@(posedge clk) disable iff (!unit_rst_n || flush) texel_valid
      |-> (texel_channels != '0) && ((texel_channels & channels_seen_reg) == '0))
  else $error("atw_ldc_top: texel entry repeats a channel of its pixel");

  a_texel_channels_cover :
  assert property (@(posedge clk) disable iff (!unit_rst_n || flush) texel_valid && texel_last
      |-> (texel_channels | channels_seen_reg) == '1)
  else $error("atw_ldc_top: last texel entry leaves a channel of its pixel out");

endmodule

bind atw_ldc_top atw_ldc_top_links_chk #(
    .MAX_READ_BURSTS(MAX_READ_BURSTS),
    .POINTER_W      ($clog2(OUT_FIFO_DEPTH) + 1)
) u_top_links_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .unit_rst_n          (unit_rst_n),
    .clk_pair_rst_n      (clk_pair_rst_n),
    .flush               (flush),
    .display_clk         (display_clk),
    .display_rst_n       (display_rst_n),
    .display_pair_rst_n  (display_pair_rst_n),
    .clk_request         (u_reset_bridge.clk_request_reg),
    .clk_request_seen    (u_reset_bridge.clk_request_seen),
    .clk_request_ack     (u_reset_bridge.clk_request_ack),
    .clk_returning       (u_reset_bridge.clk_returning_reg),
    .display_request     (u_reset_bridge.display_request_reg),
    .display_request_seen(u_reset_bridge.display_request_seen),
    .display_request_ack (u_reset_bridge.display_request_ack),
    .display_returning   (u_reset_bridge.display_returning_reg),
    .write_gray          (u_out.u_fifo.write_gray_reg),
    .read_gray           (u_out.u_fifo.read_gray_reg),
    .toggle              (u_vsync_sync.toggle_reg),
    .scan_valid          (scan_valid),
    .scan_ready          (scan_ready),
    .scan_x              (scan_x),
    .scan_y              (scan_y),
    .scan_sof            (scan_sof),
    .scan_eol            (scan_eol),
    .scan_eof            (scan_eof),
    .mesh_req_valid      (mesh_req_valid),
    .mesh_req_ready      (mesh_req_ready),
    .mesh_req_row        (mesh_req_row),
    .mesh_req_burst      (mesh_req_burst),
    .coord_valid         (coord_valid),
    .coord_ready         (coord_ready),
    .coord_u             (coord_u),
    .coord_v             (coord_v),
    .coord_sof           (coord_sof),
    .coord_eol           (coord_eol),
    .coord_eof           (coord_eof),
    .coord_poison        (coord_poison),
    .fill_req_valid      (fill_req_valid),
    .fill_req_ready      (fill_req_ready),
    .fill_req_id         (fill_req_id),
    .fill_req_row        (fill_req_row),
    .fill_req_column     (fill_req_column),
    .texel_valid         (texel_valid),
    .texel_ready         (texel_ready),
    .texel_quad          (texel_quad),
    .texel_fx            (texel_fx),
    .texel_fy            (texel_fy),
    .texel_channels      (texel_channels),
    .texel_inside        (texel_inside),
    .texel_poison        (texel_poison),
    .texel_last          (texel_last),
    .texel_sof           (texel_sof),
    .texel_eol           (texel_eol),
    .texel_eof           (texel_eof),
    .pixel_valid         (pixel_valid),
    .pixel_ready         (pixel_ready),
    .pixel_data          (pixel_data),
    .pixel_sof           (pixel_sof),
    .pixel_eol           (pixel_eol),
    .pixel_eof           (pixel_eof)
);
