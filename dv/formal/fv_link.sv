// Formal harness of the link credits, on the TX links of jun_tx and both kinds of link receiver.
module fv_link (
    input logic clk,
    input logic rst_n,

    // Free stimulus for jun_tx
    input logic [jun_pkg::TRACKER_MAX-1:0] rsp_request,
    input logic [jun_pkg::TRACKER_MAX-1:0] dat_request,
    input logic                            rxreq_rsp_valid,
    input logic                            snp_valid,
    input logic                            dbuf_read_ready,

    // Credits given by the mesh on TXRSP, TXDAT and TXSNP
    input logic [2:0] tx_credit_offer,

    // Flits sent by the partners of the receivers, and the pops and enable of the slice
    input logic [3:0] rx_flit_offer,
    input logic [3:0] rx_ready,
    input logic       enable
);

  import jun_pkg::*;

  localparam jun_cfg_t CFG = fv_cfg_pkg::FV_CFG;
  localparam int unsigned TX_CREDITS = 15;  // what the mesh may hold outstanding
  localparam int unsigned RECEIVERS = 4;
  localparam req_info_t NO_INFO = '0;

  // RESET
  logic reset_done_q;

  fv_reset u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_done(reset_done_q)
  );

  // TRANSMITTERS
  // jun_tx runs on free requests, so every order of flits reaches its links. The message fields
  // play no part in the credits and are held at zero.
  logic                   rxreq_rsp_ready;
  logic                   rsp_grant_valid;
  logic [    ENTRY_W-1:0] rsp_grant_entry;
  logic                   dat_grant_valid;
  logic [    ENTRY_W-1:0] dat_grant_entry;
  logic                   dat_done_valid;
  logic [    ENTRY_W-1:0] dat_done_entry;
  logic                   dbuf_read_valid;
  logic [DBUF_LINE_W-1:0] dbuf_read_line;
  logic                   snp_ready;
  rsp_flit_t              txrsp_flit;
  dat_flit_t              txdat_flit;
  snp_flit_t              txsnp_flit;
  logic [2:0]             tx_flit_valid;
  logic [2:0]             tx_credit_return;

  jun_tx #(
      .CFG(CFG)
  ) u_tx (
      .clk                 (clk),
      .rst_n               (rst_n),
      .txrsp_flit_valid    (tx_flit_valid[0]),
      .txrsp_flit          (txrsp_flit),
      .txrsp_credit_return (tx_credit_return[0]),
      .txdat_flit_valid    (tx_flit_valid[1]),
      .txdat_flit          (txdat_flit),
      .txdat_credit_return (tx_credit_return[1]),
      .txsnp_flit_valid    (tx_flit_valid[2]),
      .txsnp_flit          (txsnp_flit),
      .txsnp_credit_return (tx_credit_return[2]),
      .entry_info          ('{default: NO_INFO}),
      .rxreq_rsp_valid     (rxreq_rsp_valid),
      .rxreq_rsp_ready     (rxreq_rsp_ready),
      .rxreq_rsp_flit      ('0),
      .rsp_request         (rsp_request),
      .rsp_opcode          ('{default: COMP}),
      .rsp_resp_err        ('{default: RESP_ERR_OK}),
      .rsp_resp            ('{default: '0}),
      .rsp_grant_valid     (rsp_grant_valid),
      .rsp_grant_entry     (rsp_grant_entry),
      .dat_request         (dat_request),
      .dat_resp            ('{default: RESP_I}),
      .dat_resp_err        ('{default: RESP_ERR_OK}),
      .dat_grant_valid     (dat_grant_valid),
      .dat_grant_entry     (dat_grant_entry),
      .dat_done_valid      (dat_done_valid),
      .dat_done_entry      (dat_done_entry),
      .dbuf_read_valid     (dbuf_read_valid),
      .dbuf_read_ready     (dbuf_read_ready),
      .dbuf_read_line      (dbuf_read_line),
      .dbuf_read_data      ('0),
      .dbuf_read_data_upper('0),
      .snp_valid           (snp_valid),
      .snp_ready           (snp_ready),
      .snp_flit            ('0)
  );

  // The mesh counts the credits it gave on each TX link and has not yet seen used by a flit. It
  // gives one only while it would then hold at most 15 outstanding.
  logic [2:0][4:0] tx_outstanding_q;
  logic [2:0][3:0] tx_credits;

  assign tx_credits[0] = u_tx.u_txrsp.credits_q;
  assign tx_credits[1] = u_tx.u_txdat.credits_q;
  assign tx_credits[2] = u_tx.u_txsnp.credits_q;

  for (genvar link = 0; link < 3; link++) begin : gen_tx_rule
    always_comb begin
      if (reset_done_q) begin
        m_tx_credit_room : assume (!tx_credit_offer[link]
                                   || int'(tx_outstanding_q[link]) - int'(tx_flit_valid[link])
                                   < TX_CREDITS);
      end
    end
  end

  assign tx_credit_return = reset_done_q ? tx_credit_offer : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_outstanding_q <= '0;
    end else begin
      for (int link = 0; link < 3; link++) begin
        tx_outstanding_q[link] <= tx_outstanding_q[link] + 5'(tx_credit_return[link])
            - 5'(tx_flit_valid[link]);
      end
    end
  end

  // RECEIVERS
  // RXREQ receives through a head register and the other channels through a plain buffer with a
  // stage behind it. Each kind runs at the default link depth of 8 and at the largest, 15.
  localparam int unsigned DEPTHS[RECEIVERS] = '{8, 8, 15, 15};

  logic [RECEIVERS-1:0]      rx_flit_valid;
  logic [RECEIVERS-1:0]      rx_credit_return;
  logic [RECEIVERS-1:0]      rx_pop;
  logic [RECEIVERS-1:0][3:0] rx_owed;
  logic [RECEIVERS-1:0][3:0] rx_buffered;
  logic [RECEIVERS-1:0]      rx_buffer_sane;  // the buffer's count agrees with its parts

  for (genvar index = 0; index < RECEIVERS; index++) begin : gen_rx
    logic [7:0] out_flit;

    if (index % 2 == 0) begin : gen_head
      logic out_valid;

      jun_link_rx #(
          .DEPTH        (DEPTHS[index]),
          .HEAD_REGISTER(1'b1)
      ) u_rx (
          .clk          (clk),
          .rst_n        (rst_n),
          .enable       (enable),
          .flit_valid   (rx_flit_valid[index]),
          .flit         ('0),
          .credit_return(rx_credit_return[index]),
          .out_valid    (out_valid),
          .out_ready    (rx_ready[index]),
          .out_flit     (out_flit)
      );

      assign rx_pop[index]      = out_valid && rx_ready[index];
      assign rx_owed[index]     = 4'(u_rx.owed_q);
      assign rx_buffered[index] = 4'(u_rx.buffer_count);
      assign rx_buffer_sane[index] =
          int'(u_rx.gen_head_register.u_buffer.u_tail.count_q) < DEPTHS[index]
          && (u_rx.gen_head_register.u_buffer.u_tail.count_q == '0
              || u_rx.gen_head_register.u_buffer.head_valid_q);
    end else begin : gen_stage
      logic       head_valid;
      logic       taken_valid;
      logic [7:0] taken_flit;

      jun_link_rx_stage #(
          .DEPTH(DEPTHS[index])
      ) u_rx (
          .clk          (clk),
          .rst_n        (rst_n),
          .enable       (enable),
          .flit_valid   (rx_flit_valid[index]),
          .flit         ('0),
          .credit_return(rx_credit_return[index]),
          .ready        (rx_ready[index]),
          .head_valid   (head_valid),
          .head_flit    (out_flit),
          .pop          (rx_pop[index]),
          .taken_valid  (taken_valid),
          .taken_flit   (taken_flit)
      );

      assign rx_owed[index]     = 4'(u_rx.u_rx.owed_q);
      assign rx_buffered[index] = 4'(u_rx.u_rx.buffer_count);
      assign rx_buffer_sane[index] = int'(u_rx.u_rx.gen_buffer.u_buffer.count_q) <= DEPTHS[index];
    end
  end

  // Each partner counts the credits it holds and sends only while it holds one. The harness
  // counts the flits waiting in each receiver.
  logic [RECEIVERS-1:0][4:0] rx_partner_q;
  logic [RECEIVERS-1:0][4:0] rx_held_q;
  logic [RECEIVERS-1:0]      rx_owed_due_q;  // a credit was owed in an enabled cycle
  logic                      enable_q;

  assign rx_flit_valid = reset_done_q ? rx_flit_offer : '0;

  for (genvar index = 0; index < RECEIVERS; index++) begin : gen_rx_rule
    always_comb begin
      if (reset_done_q) begin
        m_rx_partner_credit : assume (!rx_flit_offer[index] || rx_partner_q[index] != '0);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_partner_q  <= '0;
      rx_held_q     <= '0;
      rx_owed_due_q <= '0;
      enable_q      <= 1'b0;
    end else begin
      for (int index = 0; index < RECEIVERS; index++) begin
        rx_partner_q[index] <= rx_partner_q[index] + 5'(rx_credit_return[index])
            - 5'(rx_flit_valid[index]);
        rx_held_q[index] <= rx_held_q[index] + 5'(rx_flit_valid[index]) - 5'(rx_pop[index]);
        rx_owed_due_q[index] <= enable && rx_owed[index] != '0;
      end
      enable_q <= enable;
    end
  end

  // PROPERTIES
  for (genvar link = 0; link < 3; link++) begin : gen_tx_check
    always_comb begin
      if (reset_done_q && rst_n) begin
        // A flit reaches the mesh only on a credit it gave
        a_tx_flit_credit : assert (!tx_flit_valid[link] || tx_outstanding_q[link] != '0);

        // The count stays within 15, and every credit given is held or spent on a flit on its
        // way, so none is lost or made
        a_tx_credits_kept : assert (int'(tx_credits[link]) <= TX_CREDITS
                                    && 5'(tx_credits[link]) + 5'(tx_flit_valid[link])
                                    == tx_outstanding_q[link]);
      end
    end
  end

  for (genvar index = 0; index < RECEIVERS; index++) begin : gen_rx_check
    always_comb begin
      if (reset_done_q && rst_n) begin
        // A flit sent on a credit finds room, and credits go out only after enable
        a_rx_flit_room : assert (!rx_flit_valid[index] || int'(rx_held_q[index]) < DEPTHS[index]);
        a_rx_after_enable : assert (!rx_credit_return[index] || enable_q);

        // The partner never holds more than the depth, and each place of the buffer is a
        // credit owed, one on its way, one the partner holds or a flit waiting
        a_rx_credits_kept : assert (int'(rx_partner_q[index]) <= DEPTHS[index]
                                    && int'(rx_owed[index]) + int'(rx_credit_return[index])
                                    + int'(rx_partner_q[index]) + int'(rx_held_q[index])
                                    == DEPTHS[index]);

        // An owed credit goes out in the next cycle while enabled
        a_rx_owed_sent : assert (!rx_owed_due_q[index] || rx_credit_return[index]);

        h_rx_count : assert (rx_held_q[index] == 5'(rx_buffered[index]) && rx_buffer_sane[index]);
      end
    end
  end

endmodule
