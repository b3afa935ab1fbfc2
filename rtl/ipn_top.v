// Ipatinga-NTB top level.
// Two PCIe endpoint ports (host and secure) are joined at their transaction layer. Each
// port (ipn_port) holds its ingress and egress units, each direction (ipn_dir) the queues
// and the read path between the two ports. The control registers, the error unit, the
// scratchpads and the audit log serve both.

`include "ipn_defs.vh"

module ipn_top #(
    parameter integer LUT_WINDOW_EN = 1,
    parameter integer DOORBELL_EN   = 1,
    parameter integer READ_PATH_EN  = 1
) (
    input wire clk,
    input wire rst_n,
    input wire host_rst_n,
    input wire secure_rst_n,

    // host RX stream
    input  wire [   `IPN_DATA_W-1:0] s_host_rx_data,
    input  wire                      s_host_rx_valid,
    output wire                      s_host_rx_ready,
    input  wire                      s_host_rx_sop,
    input  wire                      s_host_rx_eop,
    input  wire [     `IPN_BV_W-1:0] s_host_rx_byte_valid,
    input  wire [`IPN_BAR_HIT_W-1:0] s_host_rx_bar_hit,
    input  wire                      s_host_rx_poison,

    // host TX stream
    output wire [`IPN_DATA_W-1:0] m_host_tx_data,
    output wire                   m_host_tx_valid,
    input  wire                   m_host_tx_ready,
    output wire                   m_host_tx_sop,
    output wire                   m_host_tx_eop,
    output wire [  `IPN_BV_W-1:0] m_host_tx_byte_valid,
    output wire                   m_host_tx_poison,

    // host partner credits
    input wire [  `IPN_HDR_CRED_W-1:0] host_partner_ph_limit,
    input wire [ `IPN_DATA_CRED_W-1:0] host_partner_pd_limit,
    input wire [  `IPN_HDR_CRED_W-1:0] host_partner_nph_limit,
    input wire [ `IPN_DATA_CRED_W-1:0] host_partner_npd_limit,
    input wire [  `IPN_HDR_CRED_W-1:0] host_partner_cplh_limit,
    input wire [ `IPN_DATA_CRED_W-1:0] host_partner_cpld_limit,
    input wire [`IPN_CRED_CLASSES-1:0] host_partner_infinite,

    // host receive releases and initial credits
    output wire [  `IPN_REL_HDR_W-1:0] host_rx_release_ph,
    output wire [ `IPN_REL_DATA_W-1:0] host_rx_release_pd,
    output wire [  `IPN_REL_HDR_W-1:0] host_rx_release_nph,
    output wire [ `IPN_REL_DATA_W-1:0] host_rx_release_npd,
    output wire [ `IPN_HDR_CRED_W-1:0] host_rx_init_ph,
    output wire [`IPN_DATA_CRED_W-1:0] host_rx_init_pd,
    output wire [ `IPN_HDR_CRED_W-1:0] host_rx_init_nph,
    output wire [`IPN_DATA_CRED_W-1:0] host_rx_init_npd,
    output wire [ `IPN_HDR_CRED_W-1:0] host_rx_init_cplh,
    output wire [`IPN_DATA_CRED_W-1:0] host_rx_init_cpld,

    // host config shadow
    input wire [   `IPN_BUS_W-1:0] host_cfg_bus,
    input wire [`IPN_DEVICE_W-1:0] host_cfg_device,
    input wire [  `IPN_ADDR_W-1:0] host_cfg_bar0_base,
    input wire [  `IPN_ADDR_W-1:0] host_cfg_bar2_base,
    input wire [  `IPN_ADDR_W-1:0] host_cfg_bar4_base,
    input wire [   `IPN_MPS_W-1:0] host_cfg_mps,
    input wire [   `IPN_MPS_W-1:0] host_cfg_mrrs,
    input wire                     host_cfg_bus_master_en,
    input wire                     host_cfg_msix_en,
    input wire                     host_cfg_msix_mask,

    // host error requests
    output wire                       m_host_err_valid,
    input  wire                       m_host_err_ready,
    output wire [`IPN_ERR_TYPE_W-1:0] m_host_err_type,
    output wire [     `IPN_HDR_W-1:0] m_host_err_header,

    // secure RX stream
    input  wire [   `IPN_DATA_W-1:0] s_secure_rx_data,
    input  wire                      s_secure_rx_valid,
    output wire                      s_secure_rx_ready,
    input  wire                      s_secure_rx_sop,
    input  wire                      s_secure_rx_eop,
    input  wire [     `IPN_BV_W-1:0] s_secure_rx_byte_valid,
    input  wire [`IPN_BAR_HIT_W-1:0] s_secure_rx_bar_hit,
    input  wire                      s_secure_rx_poison,

    // secure TX stream
    output wire [`IPN_DATA_W-1:0] m_secure_tx_data,
    output wire                   m_secure_tx_valid,
    input  wire                   m_secure_tx_ready,
    output wire                   m_secure_tx_sop,
    output wire                   m_secure_tx_eop,
    output wire [  `IPN_BV_W-1:0] m_secure_tx_byte_valid,
    output wire                   m_secure_tx_poison,

    // secure partner credits
    input wire [  `IPN_HDR_CRED_W-1:0] secure_partner_ph_limit,
    input wire [ `IPN_DATA_CRED_W-1:0] secure_partner_pd_limit,
    input wire [  `IPN_HDR_CRED_W-1:0] secure_partner_nph_limit,
    input wire [ `IPN_DATA_CRED_W-1:0] secure_partner_npd_limit,
    input wire [  `IPN_HDR_CRED_W-1:0] secure_partner_cplh_limit,
    input wire [ `IPN_DATA_CRED_W-1:0] secure_partner_cpld_limit,
    input wire [`IPN_CRED_CLASSES-1:0] secure_partner_infinite,

    // secure receive releases and initial credits
    output wire [  `IPN_REL_HDR_W-1:0] secure_rx_release_ph,
    output wire [ `IPN_REL_DATA_W-1:0] secure_rx_release_pd,
    output wire [  `IPN_REL_HDR_W-1:0] secure_rx_release_nph,
    output wire [ `IPN_REL_DATA_W-1:0] secure_rx_release_npd,
    output wire [ `IPN_HDR_CRED_W-1:0] secure_rx_init_ph,
    output wire [`IPN_DATA_CRED_W-1:0] secure_rx_init_pd,
    output wire [ `IPN_HDR_CRED_W-1:0] secure_rx_init_nph,
    output wire [`IPN_DATA_CRED_W-1:0] secure_rx_init_npd,
    output wire [ `IPN_HDR_CRED_W-1:0] secure_rx_init_cplh,
    output wire [`IPN_DATA_CRED_W-1:0] secure_rx_init_cpld,

    // secure config shadow
    input wire [   `IPN_BUS_W-1:0] secure_cfg_bus,
    input wire [`IPN_DEVICE_W-1:0] secure_cfg_device,
    input wire [  `IPN_ADDR_W-1:0] secure_cfg_bar0_base,
    input wire [  `IPN_ADDR_W-1:0] secure_cfg_bar2_base,
    input wire [  `IPN_ADDR_W-1:0] secure_cfg_bar4_base,
    input wire [   `IPN_MPS_W-1:0] secure_cfg_mps,
    input wire [   `IPN_MPS_W-1:0] secure_cfg_mrrs,
    input wire                     secure_cfg_bus_master_en,
    input wire                     secure_cfg_msix_en,
    input wire                     secure_cfg_msix_mask,

    // secure error requests
    output wire                       m_secure_err_valid,
    input  wire                       m_secure_err_ready,
    output wire [`IPN_ERR_TYPE_W-1:0] m_secure_err_type,
    output wire [     `IPN_HDR_W-1:0] m_secure_err_header,

    // management
    input  wire [`IPN_AXI_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                2:0] s_axil_awprot,
    input  wire                       s_axil_awvalid,
    output wire                       s_axil_awready,
    input  wire [`IPN_AXI_DATA_W-1:0] s_axil_wdata,
    input  wire [                3:0] s_axil_wstrb,
    input  wire                       s_axil_wvalid,
    output wire                       s_axil_wready,
    output wire [                1:0] s_axil_bresp,
    output wire                       s_axil_bvalid,
    input  wire                       s_axil_bready,
    input  wire [`IPN_AXI_ADDR_W-1:0] s_axil_araddr,
    input  wire [                2:0] s_axil_arprot,
    input  wire                       s_axil_arvalid,
    output wire                       s_axil_arready,
    output wire [`IPN_AXI_DATA_W-1:0] s_axil_rdata,
    output wire [                1:0] s_axil_rresp,
    output wire                       s_axil_rvalid,
    input  wire                       s_axil_rready,
    output wire                       irq
);

  // Resets
  wire host_logic_rst_n;
  wire secure_logic_rst_n;

  assign host_logic_rst_n   = rst_n & host_rst_n;
  assign secure_logic_rst_n = rst_n & secure_rst_n;

  // Live configuration
  wire                                        live_epoch;
  wire [                                 1:0] host_dwin_enable;
  wire [                                 1:0] host_dwin_allow_posted;
  wire [                                 1:0] host_dwin_allow_np;
  wire [               2*`IPN_WIN_SIZE_W-1:0] host_dwin_size;
  wire [                   2*`IPN_ADDR_W-1:0] host_dwin_target;
  wire [                                 1:0] secure_dwin_enable;
  wire [                                 1:0] secure_dwin_allow_posted;
  wire [                                 1:0] secure_dwin_allow_np;
  wire [               2*`IPN_WIN_SIZE_W-1:0] secure_dwin_size;
  wire [                   2*`IPN_ADDR_W-1:0] secure_dwin_target;
  wire [                                 1:0] oneway_enable;
  wire [                                 1:0] oneway_dir;
  wire [            2*`IPN_SECURE_RANGES-1:0] secure_range_enable;
  wire [2*`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] secure_range_base;
  wire [2*`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] secure_range_limit;
  wire                                        lock;

  // Plain registers and time
  wire [                                15:0] cpl_timeout_us;
  wire [                                 9:0] tick_div;
  wire [                                31:0] pacer_credits;
  wire [                                15:0] pacer_interval;
  wire                                        us_tick;
  wire [                                31:0] time_us;

  // Error unit and counters
  wire                                        containment;
  wire [                 `IPN_ERR_TYPE_W-1:0] contain_cause;
  wire [                                31:0] contain_mask;
  wire                                        contain_exit;
  wire [       `IPN_CNT_COUNT*`IPN_CNT_W-1:0] host_counters;
  wire [       `IPN_CNT_COUNT*`IPN_CNT_W-1:0] secure_counters;
  wire [                  `IPN_CNT_COUNT-1:0] host_counter_clear;
  wire [                  `IPN_CNT_COUNT-1:0] secure_counter_clear;
  wire [                                 7:0] irq_events;
  wire [                                31:0] host_drop_count;
  wire [                                31:0] secure_drop_count;

  // Audit log and scratchpads
  wire                                        log_pop;
  wire [                                 8:0] log_count;
  wire [                                15:0] log_dropped;
  wire [                               255:0] log_data;
  wire                                        log_written;
  wire                                        log_drop_event;
  wire                                        host_rec_valid;
  wire [                      `IPN_HDR_W-1:0] host_rec_header;
  wire [                   `IPN_REASON_W-1:0] host_rec_reason;
  wire [                 `IPN_ERR_TYPE_W-1:0] host_rec_err_type;
  wire                                        host_rec_epoch;
  wire                                        host_rec_posted;
  wire                                        secure_rec_valid;
  wire [                      `IPN_HDR_W-1:0] secure_rec_header;
  wire [                   `IPN_REASON_W-1:0] secure_rec_reason;
  wire [                 `IPN_ERR_TYPE_W-1:0] secure_rec_err_type;
  wire                                        secure_rec_epoch;
  wire                                        secure_rec_posted;
  wire                                        slow_rec_valid;
  wire                                        slow_rec_ready;
  wire [                      `IPN_HDR_W-1:0] slow_rec_header;
  wire [                   `IPN_REASON_W-1:0] slow_rec_reason;
  wire [                 `IPN_ERR_TYPE_W-1:0] slow_rec_err_type;
  wire                                        slow_rec_port;
  wire                                        slow_rec_epoch;
  wire                                        slow_rec_posted;
  wire [                                 3:0] rec_lost_count;
  wire [             `IPN_SCRATCHPADS*32-1:0] scratch_rd_data;

  // Port H toward the error unit and scratchpads
  wire                                        host_ev_valid;
  wire [                 `IPN_ERR_TYPE_W-1:0] host_ev_err_type;
  wire [                   `IPN_REASON_W-1:0] host_ev_reason;
  wire                                        host_ev_posted;
  wire                                        host_ev_forwarded;
  wire [                      `IPN_HDR_W-1:0] host_ev_header;
  wire                                        host_ev_epoch;
  wire                                        host_bme_discard;
  wire                                        host_cpl_valid;
  wire [                      `IPN_HDR_W-1:0] host_cpl_header;
  wire                                        host_cpl_poisoned;
  wire                                        host_cpl_malformed;
  wire [                      `IPN_SEQ_W-1:0] host_cpl_stamp;
  wire                                        host_cpl_beat_valid;
  wire                                        host_cpl_beat_sop;
  wire                                        host_cpl_beat_eop;
  wire [                     `IPN_DATA_W-1:0] host_cpl_beat_data;
  wire [                       `IPN_BV_W-1:0] host_cpl_beat_byte_valid;
  wire                                        host_scratch_wr_valid;
  wire [        $clog2(`IPN_SCRATCHPADS)-1:0] host_scratch_wr_index;
  wire [                                63:0] host_scratch_wr_data;
  wire [                                 7:0] host_scratch_wr_be;

  // Port S toward the error unit and scratchpads
  wire                                        secure_ev_valid;
  wire [                 `IPN_ERR_TYPE_W-1:0] secure_ev_err_type;
  wire [                   `IPN_REASON_W-1:0] secure_ev_reason;
  wire                                        secure_ev_posted;
  wire                                        secure_ev_forwarded;
  wire [                      `IPN_HDR_W-1:0] secure_ev_header;
  wire                                        secure_ev_epoch;
  wire                                        secure_bme_discard;
  wire                                        secure_cpl_valid;
  wire [                      `IPN_HDR_W-1:0] secure_cpl_header;
  wire                                        secure_cpl_poisoned;
  wire                                        secure_cpl_malformed;
  wire [                      `IPN_SEQ_W-1:0] secure_cpl_stamp;
  wire                                        secure_cpl_beat_valid;
  wire                                        secure_cpl_beat_sop;
  wire                                        secure_cpl_beat_eop;
  wire [                     `IPN_DATA_W-1:0] secure_cpl_beat_data;
  wire [                       `IPN_BV_W-1:0] secure_cpl_beat_byte_valid;
  wire                                        secure_scratch_wr_valid;
  wire [        $clog2(`IPN_SCRATCHPADS)-1:0] secure_scratch_wr_index;
  wire [                                63:0] secure_scratch_wr_data;
  wire [                                 7:0] secure_scratch_wr_be;

  // Direction H2S
  wire [                      `IPN_SEQ_W-1:0] h2s_arrival_count;
  wire [                      `IPN_SEQ_W-1:0] h2s_retire_count;
  wire                                        h2s_discard_valid;
  wire [                                 6:0] h2s_discard_count;
  wire                                        h2s_discard_cause_egress;
  wire                                        h2s_ev_cpl_valid;
  wire [                 `IPN_ERR_TYPE_W-1:0] h2s_ev_cpl_err_type;
  wire [                   `IPN_REASON_W-1:0] h2s_ev_cpl_reason;
  wire [                      `IPN_HDR_W-1:0] h2s_ev_cpl_header;
  wire                                        h2s_ev_cpl_epoch;
  wire                                        h2s_ev_timeout_valid;
  wire [                      `IPN_HDR_W-1:0] h2s_ev_timeout_header;
  wire                                        h2s_ev_timeout_epoch;
  wire                                        h2s_ev_abort_valid;
  wire [                      `IPN_HDR_W-1:0] h2s_ev_abort_header;
  wire                                        h2s_ev_abort_epoch;
  wire [                    `IPN_WINDOWS-1:0] h2s_win_busy;
  wire                                        h2s_empty;
  wire                                        h2s_alloc_valid;
  wire [                 `IPN_MAX_ROWS_W-1:0] h2s_alloc_rows;
  wire [            `IPN_TLP_DATA_CRED_W-1:0] h2s_alloc_data_credits;
  wire                                        h2s_alloc_ok;
  wire [                      `IPN_SEQ_W-1:0] h2s_alloc_seq;
  wire [                   `IPN_PQ_ROW_W-1:0] h2s_alloc_row;
  wire                                        h2s_pay_wr_valid;
  wire [                   `IPN_PQ_ROW_W-1:0] h2s_pay_wr_row;
  wire [                     `IPN_DATA_W-1:0] h2s_pay_wr_data;
  wire                                        h2s_rec_wr_valid;
  wire [                      `IPN_SEQ_W-1:0] h2s_rec_wr_seq;
  wire [                `IPN_PREC_KIND_W-1:0] h2s_rec_wr_kind;
  wire [                     `IPN_ADDR_W-1:0] h2s_rec_wr_addr;
  wire [                      `IPN_LEN_W-1:0] h2s_rec_wr_length;
  wire [                       `IPN_BE_W-1:0] h2s_rec_wr_first_be;
  wire [                       `IPN_BE_W-1:0] h2s_rec_wr_last_be;
  wire [                       `IPN_TC_W-1:0] h2s_rec_wr_tc;
  wire [                     `IPN_ATTR_W-1:0] h2s_rec_wr_attr;
  wire                                        h2s_release_valid;
  wire [                  `IPN_REL_HDR_W-1:0] h2s_release_ph;
  wire [                 `IPN_REL_DATA_W-1:0] h2s_release_pd;
  wire                                        h2s_np_push_valid;
  wire [                     `IPN_ADDR_W-1:0] h2s_np_push_addr;
  wire [                      `IPN_LEN_W-1:0] h2s_np_push_length;
  wire [                       `IPN_BE_W-1:0] h2s_np_push_first_be;
  wire [                       `IPN_BE_W-1:0] h2s_np_push_last_be;
  wire [                      `IPN_RID_W-1:0] h2s_np_push_requester_id;
  wire [                      `IPN_TAG_W-1:0] h2s_np_push_tag;
  wire [                       `IPN_TC_W-1:0] h2s_np_push_tc;
  wire [                     `IPN_ATTR_W-1:0] h2s_np_push_attr;
  wire [                      `IPN_SEQ_W-1:0] h2s_np_push_stamp;
  wire                                        h2s_np_push_window;
  wire                                        h2s_np_push_epoch;
  wire                                        h2s_np_release_valid;
  wire                                        h2s_rcpl_valid;
  wire                                        h2s_rcpl_ready;
  wire [               `IPN_CPL_STATUS_W-1:0] h2s_rcpl_status;
  wire [                     `IPN_BCNT_W-1:0] h2s_rcpl_byte_count;
  wire [                    `IPN_LADDR_W-1:0] h2s_rcpl_lower_addr;
  wire [                      `IPN_RID_W-1:0] h2s_rcpl_requester_id;
  wire [                      `IPN_TAG_W-1:0] h2s_rcpl_tag;
  wire [                       `IPN_TC_W-1:0] h2s_rcpl_tc;
  wire [                     `IPN_ATTR_W-1:0] h2s_rcpl_attr;
  wire [                 `IPN_RCPL_LEN_W-1:0] h2s_rcpl_length;
  wire [                 `IPN_CBUF_ROW_W-1:0] h2s_rcpl_row;
  wire [                  `IPN_DW_LANE_W-1:0] h2s_rcpl_dw;
  wire                                        h2s_rcpl_poison;
  wire [           `IPN_RCPL_DATA_CRED_W-1:0] h2s_rcpl_data_credits;
  wire                                        h2s_rcpl_sent;
  wire                                        h2s_cbuf_rd_en;
  wire [                 `IPN_CBUF_ROW_W-1:0] h2s_cbuf_rd_row;
  wire [                     `IPN_DATA_W-1:0] h2s_cbuf_rd_data;
  wire                                        h2s_head_valid;
  wire [                     `IPN_ADDR_W-1:0] h2s_head_addr;
  wire [                      `IPN_LEN_W-1:0] h2s_head_length;
  wire [                       `IPN_BE_W-1:0] h2s_head_first_be;
  wire [                       `IPN_BE_W-1:0] h2s_head_last_be;
  wire [                       `IPN_TC_W-1:0] h2s_head_tc;
  wire [                     `IPN_ATTR_W-1:0] h2s_head_attr;
  wire [                   `IPN_PQ_ROW_W-1:0] h2s_head_row;
  wire                                        h2s_head_retire;
  wire                                        h2s_head_discard;
  wire                                        h2s_flush;
  wire                                        h2s_pay_rd_en;
  wire [                   `IPN_PQ_ROW_W-1:0] h2s_pay_rd_row;
  wire [                     `IPN_DATA_W-1:0] h2s_pay_rd_data;
  wire                                        h2s_doorbell_valid;
  wire [                  `IPN_DOORBELLS-1:0] h2s_doorbell_bits;
  wire                                        h2s_piece_valid;
  wire                                        h2s_piece_ready;
  wire [                     `IPN_ADDR_W-1:0] h2s_piece_addr;
  wire [                      `IPN_LEN_W-1:0] h2s_piece_length;
  wire [                       `IPN_BE_W-1:0] h2s_piece_first_be;
  wire [                       `IPN_BE_W-1:0] h2s_piece_last_be;
  wire [                      `IPN_TAG_W-1:0] h2s_piece_tag;
  wire [                       `IPN_TC_W-1:0] h2s_piece_tc;
  wire [                     `IPN_ATTR_W-1:0] h2s_piece_attr;

  // Direction S2H
  wire [                      `IPN_SEQ_W-1:0] s2h_arrival_count;
  wire [                      `IPN_SEQ_W-1:0] s2h_retire_count;
  wire                                        s2h_discard_valid;
  wire [                                 6:0] s2h_discard_count;
  wire                                        s2h_discard_cause_egress;
  wire                                        s2h_ev_cpl_valid;
  wire [                 `IPN_ERR_TYPE_W-1:0] s2h_ev_cpl_err_type;
  wire [                   `IPN_REASON_W-1:0] s2h_ev_cpl_reason;
  wire [                      `IPN_HDR_W-1:0] s2h_ev_cpl_header;
  wire                                        s2h_ev_cpl_epoch;
  wire                                        s2h_ev_timeout_valid;
  wire [                      `IPN_HDR_W-1:0] s2h_ev_timeout_header;
  wire                                        s2h_ev_timeout_epoch;
  wire                                        s2h_ev_abort_valid;
  wire [                      `IPN_HDR_W-1:0] s2h_ev_abort_header;
  wire                                        s2h_ev_abort_epoch;
  wire [                    `IPN_WINDOWS-1:0] s2h_win_busy;
  wire                                        s2h_empty;
  wire                                        s2h_alloc_valid;
  wire [                 `IPN_MAX_ROWS_W-1:0] s2h_alloc_rows;
  wire [            `IPN_TLP_DATA_CRED_W-1:0] s2h_alloc_data_credits;
  wire                                        s2h_alloc_ok;
  wire [                      `IPN_SEQ_W-1:0] s2h_alloc_seq;
  wire [                   `IPN_PQ_ROW_W-1:0] s2h_alloc_row;
  wire                                        s2h_pay_wr_valid;
  wire [                   `IPN_PQ_ROW_W-1:0] s2h_pay_wr_row;
  wire [                     `IPN_DATA_W-1:0] s2h_pay_wr_data;
  wire                                        s2h_rec_wr_valid;
  wire [                      `IPN_SEQ_W-1:0] s2h_rec_wr_seq;
  wire [                `IPN_PREC_KIND_W-1:0] s2h_rec_wr_kind;
  wire [                     `IPN_ADDR_W-1:0] s2h_rec_wr_addr;
  wire [                      `IPN_LEN_W-1:0] s2h_rec_wr_length;
  wire [                       `IPN_BE_W-1:0] s2h_rec_wr_first_be;
  wire [                       `IPN_BE_W-1:0] s2h_rec_wr_last_be;
  wire [                       `IPN_TC_W-1:0] s2h_rec_wr_tc;
  wire [                     `IPN_ATTR_W-1:0] s2h_rec_wr_attr;
  wire                                        s2h_release_valid;
  wire [                  `IPN_REL_HDR_W-1:0] s2h_release_ph;
  wire [                 `IPN_REL_DATA_W-1:0] s2h_release_pd;
  wire                                        s2h_np_push_valid;
  wire [                     `IPN_ADDR_W-1:0] s2h_np_push_addr;
  wire [                      `IPN_LEN_W-1:0] s2h_np_push_length;
  wire [                       `IPN_BE_W-1:0] s2h_np_push_first_be;
  wire [                       `IPN_BE_W-1:0] s2h_np_push_last_be;
  wire [                      `IPN_RID_W-1:0] s2h_np_push_requester_id;
  wire [                      `IPN_TAG_W-1:0] s2h_np_push_tag;
  wire [                       `IPN_TC_W-1:0] s2h_np_push_tc;
  wire [                     `IPN_ATTR_W-1:0] s2h_np_push_attr;
  wire [                      `IPN_SEQ_W-1:0] s2h_np_push_stamp;
  wire                                        s2h_np_push_window;
  wire                                        s2h_np_push_epoch;
  wire                                        s2h_np_release_valid;
  wire                                        s2h_rcpl_valid;
  wire                                        s2h_rcpl_ready;
  wire [               `IPN_CPL_STATUS_W-1:0] s2h_rcpl_status;
  wire [                     `IPN_BCNT_W-1:0] s2h_rcpl_byte_count;
  wire [                    `IPN_LADDR_W-1:0] s2h_rcpl_lower_addr;
  wire [                      `IPN_RID_W-1:0] s2h_rcpl_requester_id;
  wire [                      `IPN_TAG_W-1:0] s2h_rcpl_tag;
  wire [                       `IPN_TC_W-1:0] s2h_rcpl_tc;
  wire [                     `IPN_ATTR_W-1:0] s2h_rcpl_attr;
  wire [                 `IPN_RCPL_LEN_W-1:0] s2h_rcpl_length;
  wire [                 `IPN_CBUF_ROW_W-1:0] s2h_rcpl_row;
  wire [                  `IPN_DW_LANE_W-1:0] s2h_rcpl_dw;
  wire                                        s2h_rcpl_poison;
  wire [           `IPN_RCPL_DATA_CRED_W-1:0] s2h_rcpl_data_credits;
  wire                                        s2h_rcpl_sent;
  wire                                        s2h_cbuf_rd_en;
  wire [                 `IPN_CBUF_ROW_W-1:0] s2h_cbuf_rd_row;
  wire [                     `IPN_DATA_W-1:0] s2h_cbuf_rd_data;
  wire                                        s2h_head_valid;
  wire [                     `IPN_ADDR_W-1:0] s2h_head_addr;
  wire [                      `IPN_LEN_W-1:0] s2h_head_length;
  wire [                       `IPN_BE_W-1:0] s2h_head_first_be;
  wire [                       `IPN_BE_W-1:0] s2h_head_last_be;
  wire [                       `IPN_TC_W-1:0] s2h_head_tc;
  wire [                     `IPN_ATTR_W-1:0] s2h_head_attr;
  wire [                   `IPN_PQ_ROW_W-1:0] s2h_head_row;
  wire                                        s2h_head_retire;
  wire                                        s2h_head_discard;
  wire                                        s2h_flush;
  wire                                        s2h_pay_rd_en;
  wire [                   `IPN_PQ_ROW_W-1:0] s2h_pay_rd_row;
  wire [                     `IPN_DATA_W-1:0] s2h_pay_rd_data;
  wire                                        s2h_doorbell_valid;
  wire [                  `IPN_DOORBELLS-1:0] s2h_doorbell_bits;
  wire                                        s2h_piece_valid;
  wire                                        s2h_piece_ready;
  wire [                     `IPN_ADDR_W-1:0] s2h_piece_addr;
  wire [                      `IPN_LEN_W-1:0] s2h_piece_length;
  wire [                       `IPN_BE_W-1:0] s2h_piece_first_be;
  wire [                       `IPN_BE_W-1:0] s2h_piece_last_be;
  wire [                      `IPN_TAG_W-1:0] s2h_piece_tag;
  wire [                       `IPN_TC_W-1:0] s2h_piece_tc;
  wire [                     `IPN_ATTR_W-1:0] s2h_piece_attr;

  // BAR0 hits come from the controllers, so the BAR0 bases are not needed
  wire                                        unused_later;

  assign unused_later = ^{host_cfg_bar0_base, secure_cfg_bar0_base, tick_div};

  // One-way entry and exit
  wire                         host_posted_filter;
  wire                         secure_posted_filter;
  wire                         pacer_stop;
  wire                         host_exit_ready;
  wire                         secure_exit_ready;
  wire                         h2s_send_empty;
  wire                         s2h_send_empty;
  wire                         host_posted_idle;
  wire                         secure_posted_idle;

  // Commit hold and the lookup-table windows
  wire [     `IPN_WINDOWS-1:0] host_hold;
  wire [     `IPN_WINDOWS-1:0] secure_hold;
  wire [                  1:0] host_lwin_enable;
  wire [                  1:0] host_lwin_allow_posted;
  wire [                  1:0] host_lwin_allow_np;
  wire [2*`IPN_WIN_SIZE_W-1:0] host_lwin_size;
  wire [                  1:0] secure_lwin_enable;
  wire [                  1:0] secure_lwin_allow_posted;
  wire [                  1:0] secure_lwin_allow_np;
  wire [2*`IPN_WIN_SIZE_W-1:0] secure_lwin_size;
  wire                         host_seg_lookup_en;
  wire [  `IPN_SEG_ADDR_W-1:0] host_seg_lookup_addr;
  wire                         host_seg_lookup_valid;
  wire [`IPN_SEG_TARGET_W-1:0] host_seg_lookup_target;
  wire                         secure_seg_lookup_en;
  wire [  `IPN_SEG_ADDR_W-1:0] secure_seg_lookup_addr;
  wire                         secure_seg_lookup_valid;
  wire [`IPN_SEG_TARGET_W-1:0] secure_seg_lookup_target;

  // ------------------------------------------------------------------
  // Ports
  ipn_port #(
      .SIDE         (`IPN_SIDE_ID_HOST),
      .LUT_WINDOW_EN(LUT_WINDOW_EN),
      .DOORBELL_EN  (DOORBELL_EN),
      .READ_PATH_EN (READ_PATH_EN)
  ) u_host_port (
      .clk                          (clk),
      .rst_n                        (host_logic_rst_n),
      .partner_rst_n                (secure_logic_rst_n),
      .s_rx_data                    (s_host_rx_data),
      .s_rx_valid                   (s_host_rx_valid),
      .s_rx_ready                   (s_host_rx_ready),
      .s_rx_sop                     (s_host_rx_sop),
      .s_rx_eop                     (s_host_rx_eop),
      .s_rx_byte_valid              (s_host_rx_byte_valid),
      .s_rx_bar_hit                 (s_host_rx_bar_hit),
      .s_rx_poison                  (s_host_rx_poison),
      .m_tx_data                    (m_host_tx_data),
      .m_tx_valid                   (m_host_tx_valid),
      .m_tx_ready                   (m_host_tx_ready),
      .m_tx_sop                     (m_host_tx_sop),
      .m_tx_eop                     (m_host_tx_eop),
      .m_tx_byte_valid              (m_host_tx_byte_valid),
      .m_tx_poison                  (m_host_tx_poison),
      .partner_ph_limit             (host_partner_ph_limit),
      .partner_pd_limit             (host_partner_pd_limit),
      .partner_nph_limit            (host_partner_nph_limit),
      .partner_npd_limit            (host_partner_npd_limit),
      .partner_cplh_limit           (host_partner_cplh_limit),
      .partner_cpld_limit           (host_partner_cpld_limit),
      .partner_infinite             (host_partner_infinite),
      .rx_release_ph                (host_rx_release_ph),
      .rx_release_pd                (host_rx_release_pd),
      .rx_release_nph               (host_rx_release_nph),
      .rx_release_npd               (host_rx_release_npd),
      .rx_init_ph                   (host_rx_init_ph),
      .rx_init_pd                   (host_rx_init_pd),
      .rx_init_nph                  (host_rx_init_nph),
      .rx_init_npd                  (host_rx_init_npd),
      .rx_init_cplh                 (host_rx_init_cplh),
      .rx_init_cpld                 (host_rx_init_cpld),
      .cfg_bus                      (host_cfg_bus),
      .cfg_device                   (host_cfg_device),
      .cfg_bar2_base                (host_cfg_bar2_base),
      .cfg_bar4_base                (host_cfg_bar4_base),
      .cfg_mps                      (host_cfg_mps),
      .cfg_bus_master_en            (host_cfg_bus_master_en),
      .cfg_msix_en                  (host_cfg_msix_en),
      .cfg_msix_mask                (host_cfg_msix_mask),
      .partner_bus_master_en        (secure_cfg_bus_master_en),
      .live_epoch                   (live_epoch),
      .dwin_enable                  (host_dwin_enable),
      .dwin_allow_posted            (host_dwin_allow_posted),
      .dwin_allow_np                (host_dwin_allow_np),
      .dwin_size                    (host_dwin_size),
      .dwin_target                  (host_dwin_target),
      .lwin_enable                  (host_lwin_enable),
      .lwin_allow_posted            (host_lwin_allow_posted),
      .lwin_allow_np                (host_lwin_allow_np),
      .lwin_size                    (host_lwin_size),
      .np_hold                      (host_hold),
      .seg_lookup_en                (host_seg_lookup_en),
      .seg_lookup_addr              (host_seg_lookup_addr),
      .seg_lookup_valid             (host_seg_lookup_valid),
      .seg_lookup_target            (host_seg_lookup_target),
      .oneway_enable                (oneway_enable),
      .oneway_dir                   (oneway_dir),
      .secure_range_enable          (secure_range_enable),
      .secure_range_base            (secure_range_base),
      .secure_range_limit           (secure_range_limit),
      .lock                         (lock),
      .containment                  (containment),
      .posted_filter                (host_posted_filter),
      .pacer_stop                   (pacer_stop),
      .pacer_credits                (pacer_credits),
      .pacer_interval               (pacer_interval),
      .exit_ready                   (host_exit_ready),
      .ev_valid                     (host_ev_valid),
      .ev_err_type                  (host_ev_err_type),
      .ev_reason                    (host_ev_reason),
      .ev_posted                    (host_ev_posted),
      .ev_forwarded                 (host_ev_forwarded),
      .ev_header                    (host_ev_header),
      .ev_epoch                     (host_ev_epoch),
      .bme_discard                  (host_bme_discard),
      .drop_count                   (host_drop_count),
      .cpl_valid                    (host_cpl_valid),
      .cpl_header                   (host_cpl_header),
      .cpl_poisoned                 (host_cpl_poisoned),
      .cpl_malformed                (host_cpl_malformed),
      .cpl_stamp                    (host_cpl_stamp),
      .cpl_beat_valid               (host_cpl_beat_valid),
      .cpl_beat_sop                 (host_cpl_beat_sop),
      .cpl_beat_eop                 (host_cpl_beat_eop),
      .cpl_beat_data                (host_cpl_beat_data),
      .cpl_beat_byte_valid          (host_cpl_beat_byte_valid),
      .scratch_wr_valid             (host_scratch_wr_valid),
      .scratch_wr_index             (host_scratch_wr_index),
      .scratch_wr_data              (host_scratch_wr_data),
      .scratch_wr_be                (host_scratch_wr_be),
      .scratch_rd_data              (scratch_rd_data),
      .outbound_alloc_valid         (h2s_alloc_valid),
      .outbound_alloc_rows          (h2s_alloc_rows),
      .outbound_alloc_data_credits  (h2s_alloc_data_credits),
      .outbound_alloc_ok            (h2s_alloc_ok),
      .outbound_alloc_seq           (h2s_alloc_seq),
      .outbound_alloc_row           (h2s_alloc_row),
      .outbound_arrival_count       (h2s_arrival_count),
      .outbound_pay_wr_valid        (h2s_pay_wr_valid),
      .outbound_pay_wr_row          (h2s_pay_wr_row),
      .outbound_pay_wr_data         (h2s_pay_wr_data),
      .outbound_rec_wr_valid        (h2s_rec_wr_valid),
      .outbound_rec_wr_seq          (h2s_rec_wr_seq),
      .outbound_rec_wr_kind         (h2s_rec_wr_kind),
      .outbound_rec_wr_addr         (h2s_rec_wr_addr),
      .outbound_rec_wr_length       (h2s_rec_wr_length),
      .outbound_rec_wr_first_be     (h2s_rec_wr_first_be),
      .outbound_rec_wr_last_be      (h2s_rec_wr_last_be),
      .outbound_rec_wr_tc           (h2s_rec_wr_tc),
      .outbound_rec_wr_attr         (h2s_rec_wr_attr),
      .outbound_release_valid       (h2s_release_valid),
      .outbound_release_ph          (h2s_release_ph),
      .outbound_release_pd          (h2s_release_pd),
      .outbound_np_push_valid       (h2s_np_push_valid),
      .outbound_np_push_addr        (h2s_np_push_addr),
      .outbound_np_push_length      (h2s_np_push_length),
      .outbound_np_push_first_be    (h2s_np_push_first_be),
      .outbound_np_push_last_be     (h2s_np_push_last_be),
      .outbound_np_push_requester_id(h2s_np_push_requester_id),
      .outbound_np_push_tag         (h2s_np_push_tag),
      .outbound_np_push_tc          (h2s_np_push_tc),
      .outbound_np_push_attr        (h2s_np_push_attr),
      .outbound_np_push_stamp       (h2s_np_push_stamp),
      .outbound_np_push_window      (h2s_np_push_window),
      .outbound_np_push_epoch       (h2s_np_push_epoch),
      .outbound_np_release_valid    (h2s_np_release_valid),
      .outbound_rcpl_valid          (h2s_rcpl_valid),
      .outbound_rcpl_ready          (h2s_rcpl_ready),
      .outbound_rcpl_status         (h2s_rcpl_status),
      .outbound_rcpl_byte_count     (h2s_rcpl_byte_count),
      .outbound_rcpl_lower_addr     (h2s_rcpl_lower_addr),
      .outbound_rcpl_requester_id   (h2s_rcpl_requester_id),
      .outbound_rcpl_tag            (h2s_rcpl_tag),
      .outbound_rcpl_tc             (h2s_rcpl_tc),
      .outbound_rcpl_attr           (h2s_rcpl_attr),
      .outbound_rcpl_length         (h2s_rcpl_length),
      .outbound_rcpl_row            (h2s_rcpl_row),
      .outbound_rcpl_dw             (h2s_rcpl_dw),
      .outbound_rcpl_poison         (h2s_rcpl_poison),
      .outbound_rcpl_data_credits   (h2s_rcpl_data_credits),
      .outbound_rcpl_sent           (h2s_rcpl_sent),
      .outbound_cbuf_rd_en          (h2s_cbuf_rd_en),
      .outbound_cbuf_rd_row         (h2s_cbuf_rd_row),
      .outbound_cbuf_rd_data        (h2s_cbuf_rd_data),
      .inbound_head_valid           (s2h_head_valid),
      .inbound_head_addr            (s2h_head_addr),
      .inbound_head_length          (s2h_head_length),
      .inbound_head_first_be        (s2h_head_first_be),
      .inbound_head_last_be         (s2h_head_last_be),
      .inbound_head_tc              (s2h_head_tc),
      .inbound_head_attr            (s2h_head_attr),
      .inbound_head_row             (s2h_head_row),
      .inbound_head_retire          (s2h_head_retire),
      .inbound_head_discard         (s2h_head_discard),
      .inbound_posted_idle          (host_posted_idle),
      .inbound_flush                (s2h_flush),
      .inbound_retire_count         (s2h_retire_count),
      .inbound_arrival_count        (s2h_arrival_count),
      .inbound_pay_rd_en            (s2h_pay_rd_en),
      .inbound_pay_rd_row           (s2h_pay_rd_row),
      .inbound_pay_rd_data          (s2h_pay_rd_data),
      .inbound_doorbell_valid       (s2h_doorbell_valid),
      .inbound_doorbell_bits        (s2h_doorbell_bits),
      .inbound_piece_valid          (s2h_piece_valid),
      .inbound_piece_ready          (s2h_piece_ready),
      .inbound_piece_addr           (s2h_piece_addr),
      .inbound_piece_length         (s2h_piece_length),
      .inbound_piece_first_be       (s2h_piece_first_be),
      .inbound_piece_last_be        (s2h_piece_last_be),
      .inbound_piece_tag            (s2h_piece_tag),
      .inbound_piece_tc             (s2h_piece_tc),
      .inbound_piece_attr           (s2h_piece_attr)
  );

  ipn_port #(
      .SIDE         (`IPN_SIDE_ID_SECURE),
      .LUT_WINDOW_EN(LUT_WINDOW_EN),
      .DOORBELL_EN  (DOORBELL_EN),
      .READ_PATH_EN (READ_PATH_EN)
  ) u_secure_port (
      .clk                          (clk),
      .rst_n                        (secure_logic_rst_n),
      .partner_rst_n                (host_logic_rst_n),
      .s_rx_data                    (s_secure_rx_data),
      .s_rx_valid                   (s_secure_rx_valid),
      .s_rx_ready                   (s_secure_rx_ready),
      .s_rx_sop                     (s_secure_rx_sop),
      .s_rx_eop                     (s_secure_rx_eop),
      .s_rx_byte_valid              (s_secure_rx_byte_valid),
      .s_rx_bar_hit                 (s_secure_rx_bar_hit),
      .s_rx_poison                  (s_secure_rx_poison),
      .m_tx_data                    (m_secure_tx_data),
      .m_tx_valid                   (m_secure_tx_valid),
      .m_tx_ready                   (m_secure_tx_ready),
      .m_tx_sop                     (m_secure_tx_sop),
      .m_tx_eop                     (m_secure_tx_eop),
      .m_tx_byte_valid              (m_secure_tx_byte_valid),
      .m_tx_poison                  (m_secure_tx_poison),
      .partner_ph_limit             (secure_partner_ph_limit),
      .partner_pd_limit             (secure_partner_pd_limit),
      .partner_nph_limit            (secure_partner_nph_limit),
      .partner_npd_limit            (secure_partner_npd_limit),
      .partner_cplh_limit           (secure_partner_cplh_limit),
      .partner_cpld_limit           (secure_partner_cpld_limit),
      .partner_infinite             (secure_partner_infinite),
      .rx_release_ph                (secure_rx_release_ph),
      .rx_release_pd                (secure_rx_release_pd),
      .rx_release_nph               (secure_rx_release_nph),
      .rx_release_npd               (secure_rx_release_npd),
      .rx_init_ph                   (secure_rx_init_ph),
      .rx_init_pd                   (secure_rx_init_pd),
      .rx_init_nph                  (secure_rx_init_nph),
      .rx_init_npd                  (secure_rx_init_npd),
      .rx_init_cplh                 (secure_rx_init_cplh),
      .rx_init_cpld                 (secure_rx_init_cpld),
      .cfg_bus                      (secure_cfg_bus),
      .cfg_device                   (secure_cfg_device),
      .cfg_bar2_base                (secure_cfg_bar2_base),
      .cfg_bar4_base                (secure_cfg_bar4_base),
      .cfg_mps                      (secure_cfg_mps),
      .cfg_bus_master_en            (secure_cfg_bus_master_en),
      .cfg_msix_en                  (secure_cfg_msix_en),
      .cfg_msix_mask                (secure_cfg_msix_mask),
      .partner_bus_master_en        (host_cfg_bus_master_en),
      .live_epoch                   (live_epoch),
      .dwin_enable                  (secure_dwin_enable),
      .dwin_allow_posted            (secure_dwin_allow_posted),
      .dwin_allow_np                (secure_dwin_allow_np),
      .dwin_size                    (secure_dwin_size),
      .dwin_target                  (secure_dwin_target),
      .lwin_enable                  (secure_lwin_enable),
      .lwin_allow_posted            (secure_lwin_allow_posted),
      .lwin_allow_np                (secure_lwin_allow_np),
      .lwin_size                    (secure_lwin_size),
      .np_hold                      (secure_hold),
      .seg_lookup_en                (secure_seg_lookup_en),
      .seg_lookup_addr              (secure_seg_lookup_addr),
      .seg_lookup_valid             (secure_seg_lookup_valid),
      .seg_lookup_target            (secure_seg_lookup_target),
      .oneway_enable                (oneway_enable),
      .oneway_dir                   (oneway_dir),
      .secure_range_enable          (secure_range_enable),
      .secure_range_base            (secure_range_base),
      .secure_range_limit           (secure_range_limit),
      .lock                         (lock),
      .containment                  (containment),
      .posted_filter                (secure_posted_filter),
      .pacer_stop                   (pacer_stop),
      .pacer_credits                (pacer_credits),
      .pacer_interval               (pacer_interval),
      .exit_ready                   (secure_exit_ready),
      .ev_valid                     (secure_ev_valid),
      .ev_err_type                  (secure_ev_err_type),
      .ev_reason                    (secure_ev_reason),
      .ev_posted                    (secure_ev_posted),
      .ev_forwarded                 (secure_ev_forwarded),
      .ev_header                    (secure_ev_header),
      .ev_epoch                     (secure_ev_epoch),
      .bme_discard                  (secure_bme_discard),
      .drop_count                   (secure_drop_count),
      .cpl_valid                    (secure_cpl_valid),
      .cpl_header                   (secure_cpl_header),
      .cpl_poisoned                 (secure_cpl_poisoned),
      .cpl_malformed                (secure_cpl_malformed),
      .cpl_stamp                    (secure_cpl_stamp),
      .cpl_beat_valid               (secure_cpl_beat_valid),
      .cpl_beat_sop                 (secure_cpl_beat_sop),
      .cpl_beat_eop                 (secure_cpl_beat_eop),
      .cpl_beat_data                (secure_cpl_beat_data),
      .cpl_beat_byte_valid          (secure_cpl_beat_byte_valid),
      .scratch_wr_valid             (secure_scratch_wr_valid),
      .scratch_wr_index             (secure_scratch_wr_index),
      .scratch_wr_data              (secure_scratch_wr_data),
      .scratch_wr_be                (secure_scratch_wr_be),
      .scratch_rd_data              (scratch_rd_data),
      .outbound_alloc_valid         (s2h_alloc_valid),
      .outbound_alloc_rows          (s2h_alloc_rows),
      .outbound_alloc_data_credits  (s2h_alloc_data_credits),
      .outbound_alloc_ok            (s2h_alloc_ok),
      .outbound_alloc_seq           (s2h_alloc_seq),
      .outbound_alloc_row           (s2h_alloc_row),
      .outbound_arrival_count       (s2h_arrival_count),
      .outbound_pay_wr_valid        (s2h_pay_wr_valid),
      .outbound_pay_wr_row          (s2h_pay_wr_row),
      .outbound_pay_wr_data         (s2h_pay_wr_data),
      .outbound_rec_wr_valid        (s2h_rec_wr_valid),
      .outbound_rec_wr_seq          (s2h_rec_wr_seq),
      .outbound_rec_wr_kind         (s2h_rec_wr_kind),
      .outbound_rec_wr_addr         (s2h_rec_wr_addr),
      .outbound_rec_wr_length       (s2h_rec_wr_length),
      .outbound_rec_wr_first_be     (s2h_rec_wr_first_be),
      .outbound_rec_wr_last_be      (s2h_rec_wr_last_be),
      .outbound_rec_wr_tc           (s2h_rec_wr_tc),
      .outbound_rec_wr_attr         (s2h_rec_wr_attr),
      .outbound_release_valid       (s2h_release_valid),
      .outbound_release_ph          (s2h_release_ph),
      .outbound_release_pd          (s2h_release_pd),
      .outbound_np_push_valid       (s2h_np_push_valid),
      .outbound_np_push_addr        (s2h_np_push_addr),
      .outbound_np_push_length      (s2h_np_push_length),
      .outbound_np_push_first_be    (s2h_np_push_first_be),
      .outbound_np_push_last_be     (s2h_np_push_last_be),
      .outbound_np_push_requester_id(s2h_np_push_requester_id),
      .outbound_np_push_tag         (s2h_np_push_tag),
      .outbound_np_push_tc          (s2h_np_push_tc),
      .outbound_np_push_attr        (s2h_np_push_attr),
      .outbound_np_push_stamp       (s2h_np_push_stamp),
      .outbound_np_push_window      (s2h_np_push_window),
      .outbound_np_push_epoch       (s2h_np_push_epoch),
      .outbound_np_release_valid    (s2h_np_release_valid),
      .outbound_rcpl_valid          (s2h_rcpl_valid),
      .outbound_rcpl_ready          (s2h_rcpl_ready),
      .outbound_rcpl_status         (s2h_rcpl_status),
      .outbound_rcpl_byte_count     (s2h_rcpl_byte_count),
      .outbound_rcpl_lower_addr     (s2h_rcpl_lower_addr),
      .outbound_rcpl_requester_id   (s2h_rcpl_requester_id),
      .outbound_rcpl_tag            (s2h_rcpl_tag),
      .outbound_rcpl_tc             (s2h_rcpl_tc),
      .outbound_rcpl_attr           (s2h_rcpl_attr),
      .outbound_rcpl_length         (s2h_rcpl_length),
      .outbound_rcpl_row            (s2h_rcpl_row),
      .outbound_rcpl_dw             (s2h_rcpl_dw),
      .outbound_rcpl_poison         (s2h_rcpl_poison),
      .outbound_rcpl_data_credits   (s2h_rcpl_data_credits),
      .outbound_rcpl_sent           (s2h_rcpl_sent),
      .outbound_cbuf_rd_en          (s2h_cbuf_rd_en),
      .outbound_cbuf_rd_row         (s2h_cbuf_rd_row),
      .outbound_cbuf_rd_data        (s2h_cbuf_rd_data),
      .inbound_head_valid           (h2s_head_valid),
      .inbound_head_addr            (h2s_head_addr),
      .inbound_head_length          (h2s_head_length),
      .inbound_head_first_be        (h2s_head_first_be),
      .inbound_head_last_be         (h2s_head_last_be),
      .inbound_head_tc              (h2s_head_tc),
      .inbound_head_attr            (h2s_head_attr),
      .inbound_head_row             (h2s_head_row),
      .inbound_head_retire          (h2s_head_retire),
      .inbound_head_discard         (h2s_head_discard),
      .inbound_posted_idle          (secure_posted_idle),
      .inbound_flush                (h2s_flush),
      .inbound_retire_count         (h2s_retire_count),
      .inbound_arrival_count        (h2s_arrival_count),
      .inbound_pay_rd_en            (h2s_pay_rd_en),
      .inbound_pay_rd_row           (h2s_pay_rd_row),
      .inbound_pay_rd_data          (h2s_pay_rd_data),
      .inbound_doorbell_valid       (h2s_doorbell_valid),
      .inbound_doorbell_bits        (h2s_doorbell_bits),
      .inbound_piece_valid          (h2s_piece_valid),
      .inbound_piece_ready          (h2s_piece_ready),
      .inbound_piece_addr           (h2s_piece_addr),
      .inbound_piece_length         (h2s_piece_length),
      .inbound_piece_first_be       (h2s_piece_first_be),
      .inbound_piece_last_be        (h2s_piece_last_be),
      .inbound_piece_tag            (h2s_piece_tag),
      .inbound_piece_tc             (h2s_piece_tc),
      .inbound_piece_attr           (h2s_piece_attr)
  );

  // ------------------------------------------------------------------
  // Directions
  ipn_dir #(
      .SIDE        (`IPN_SIDE_ID_HOST),
      .READ_PATH_EN(READ_PATH_EN)
  ) u_h2s (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .ingress_rst_n               (host_rst_n),
      .egress_rst_n                (secure_rst_n),
      .ingress_alloc_valid         (h2s_alloc_valid),
      .ingress_alloc_rows          (h2s_alloc_rows),
      .ingress_alloc_data_credits  (h2s_alloc_data_credits),
      .ingress_alloc_ok            (h2s_alloc_ok),
      .ingress_alloc_seq           (h2s_alloc_seq),
      .ingress_alloc_row           (h2s_alloc_row),
      .ingress_pay_wr_valid        (h2s_pay_wr_valid),
      .ingress_pay_wr_row          (h2s_pay_wr_row),
      .ingress_pay_wr_data         (h2s_pay_wr_data),
      .ingress_rec_wr_valid        (h2s_rec_wr_valid),
      .ingress_rec_wr_seq          (h2s_rec_wr_seq),
      .ingress_rec_wr_kind         (h2s_rec_wr_kind),
      .ingress_rec_wr_addr         (h2s_rec_wr_addr),
      .ingress_rec_wr_length       (h2s_rec_wr_length),
      .ingress_rec_wr_first_be     (h2s_rec_wr_first_be),
      .ingress_rec_wr_last_be      (h2s_rec_wr_last_be),
      .ingress_rec_wr_tc           (h2s_rec_wr_tc),
      .ingress_rec_wr_attr         (h2s_rec_wr_attr),
      .ingress_release_valid       (h2s_release_valid),
      .ingress_release_ph          (h2s_release_ph),
      .ingress_release_pd          (h2s_release_pd),
      .arrival_count               (h2s_arrival_count),
      .retire_count                (h2s_retire_count),
      .return_arrival_count        (s2h_arrival_count),
      .return_retire_count         (s2h_retire_count),
      .egress_head_valid           (h2s_head_valid),
      .egress_head_addr            (h2s_head_addr),
      .egress_head_length          (h2s_head_length),
      .egress_head_first_be        (h2s_head_first_be),
      .egress_head_last_be         (h2s_head_last_be),
      .egress_head_tc              (h2s_head_tc),
      .egress_head_attr            (h2s_head_attr),
      .egress_head_row             (h2s_head_row),
      .egress_head_retire          (h2s_head_retire),
      .egress_head_discard         (h2s_head_discard),
      .egress_posted_idle          (secure_posted_idle),
      .egress_flush                (h2s_flush),
      .egress_pay_rd_en            (h2s_pay_rd_en),
      .egress_pay_rd_row           (h2s_pay_rd_row),
      .egress_pay_rd_data          (h2s_pay_rd_data),
      .egress_doorbell_valid       (h2s_doorbell_valid),
      .egress_doorbell_bits        (h2s_doorbell_bits),
      .discard_valid               (h2s_discard_valid),
      .discard_count               (h2s_discard_count),
      .discard_cause_egress        (h2s_discard_cause_egress),
      .ingress_cfg_mps             (host_cfg_mps),
      .ingress_cfg_bus             (host_cfg_bus),
      .ingress_cfg_device          (host_cfg_device),
      .egress_cfg_mrrs             (secure_cfg_mrrs),
      .egress_cfg_bus_master_en    (secure_cfg_bus_master_en),
      .egress_cfg_bus              (secure_cfg_bus),
      .egress_cfg_device           (secure_cfg_device),
      .containment                 (containment),
      .us_tick                     (us_tick),
      .time_us                     (time_us[`IPN_US_W-1:0]),
      .cpl_timeout_us              (cpl_timeout_us),
      .ingress_np_push_valid       (h2s_np_push_valid),
      .ingress_np_push_addr        (h2s_np_push_addr),
      .ingress_np_push_length      (h2s_np_push_length),
      .ingress_np_push_first_be    (h2s_np_push_first_be),
      .ingress_np_push_last_be     (h2s_np_push_last_be),
      .ingress_np_push_requester_id(h2s_np_push_requester_id),
      .ingress_np_push_tag         (h2s_np_push_tag),
      .ingress_np_push_tc          (h2s_np_push_tc),
      .ingress_np_push_attr        (h2s_np_push_attr),
      .ingress_np_push_stamp       (h2s_np_push_stamp),
      .ingress_np_push_window      (h2s_np_push_window),
      .ingress_np_push_epoch       (h2s_np_push_epoch),
      .ingress_np_release_valid    (h2s_np_release_valid),
      .egress_piece_valid          (h2s_piece_valid),
      .egress_piece_ready          (h2s_piece_ready),
      .egress_piece_addr           (h2s_piece_addr),
      .egress_piece_length         (h2s_piece_length),
      .egress_piece_first_be       (h2s_piece_first_be),
      .egress_piece_last_be        (h2s_piece_last_be),
      .egress_piece_tag            (h2s_piece_tag),
      .egress_piece_tc             (h2s_piece_tc),
      .egress_piece_attr           (h2s_piece_attr),
      .egress_cpl_beat_valid       (secure_cpl_beat_valid),
      .egress_cpl_beat_sop         (secure_cpl_beat_sop),
      .egress_cpl_beat_eop         (secure_cpl_beat_eop),
      .egress_cpl_beat_data        (secure_cpl_beat_data),
      .egress_cpl_beat_byte_valid  (secure_cpl_beat_byte_valid),
      .egress_cpl_valid            (secure_cpl_valid),
      .egress_cpl_header           (secure_cpl_header),
      .egress_cpl_poisoned         (secure_cpl_poisoned),
      .egress_cpl_malformed        (secure_cpl_malformed),
      .egress_cpl_stamp            (secure_cpl_stamp),
      .ingress_rcpl_valid          (h2s_rcpl_valid),
      .ingress_rcpl_ready          (h2s_rcpl_ready),
      .ingress_rcpl_status         (h2s_rcpl_status),
      .ingress_rcpl_byte_count     (h2s_rcpl_byte_count),
      .ingress_rcpl_lower_addr     (h2s_rcpl_lower_addr),
      .ingress_rcpl_requester_id   (h2s_rcpl_requester_id),
      .ingress_rcpl_tag            (h2s_rcpl_tag),
      .ingress_rcpl_tc             (h2s_rcpl_tc),
      .ingress_rcpl_attr           (h2s_rcpl_attr),
      .ingress_rcpl_length         (h2s_rcpl_length),
      .ingress_rcpl_row            (h2s_rcpl_row),
      .ingress_rcpl_dw             (h2s_rcpl_dw),
      .ingress_rcpl_poison         (h2s_rcpl_poison),
      .ingress_rcpl_data_credits   (h2s_rcpl_data_credits),
      .ingress_rcpl_sent           (h2s_rcpl_sent),
      .ingress_cbuf_rd_en          (h2s_cbuf_rd_en),
      .ingress_cbuf_rd_row         (h2s_cbuf_rd_row),
      .ingress_cbuf_rd_data        (h2s_cbuf_rd_data),
      .ev_cpl_valid                (h2s_ev_cpl_valid),
      .ev_cpl_err_type             (h2s_ev_cpl_err_type),
      .ev_cpl_reason               (h2s_ev_cpl_reason),
      .ev_cpl_header               (h2s_ev_cpl_header),
      .ev_cpl_epoch                (h2s_ev_cpl_epoch),
      .ev_timeout_valid            (h2s_ev_timeout_valid),
      .ev_timeout_header           (h2s_ev_timeout_header),
      .ev_timeout_epoch            (h2s_ev_timeout_epoch),
      .ev_abort_valid              (h2s_ev_abort_valid),
      .ev_abort_header             (h2s_ev_abort_header),
      .ev_abort_epoch              (h2s_ev_abort_epoch),
      .win_busy                    (h2s_win_busy),
      .empty                       (h2s_empty),
      .send_empty                  (h2s_send_empty)
  );

  ipn_dir #(
      .SIDE        (`IPN_SIDE_ID_SECURE),
      .READ_PATH_EN(READ_PATH_EN)
  ) u_s2h (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .ingress_rst_n               (secure_rst_n),
      .egress_rst_n                (host_rst_n),
      .ingress_alloc_valid         (s2h_alloc_valid),
      .ingress_alloc_rows          (s2h_alloc_rows),
      .ingress_alloc_data_credits  (s2h_alloc_data_credits),
      .ingress_alloc_ok            (s2h_alloc_ok),
      .ingress_alloc_seq           (s2h_alloc_seq),
      .ingress_alloc_row           (s2h_alloc_row),
      .ingress_pay_wr_valid        (s2h_pay_wr_valid),
      .ingress_pay_wr_row          (s2h_pay_wr_row),
      .ingress_pay_wr_data         (s2h_pay_wr_data),
      .ingress_rec_wr_valid        (s2h_rec_wr_valid),
      .ingress_rec_wr_seq          (s2h_rec_wr_seq),
      .ingress_rec_wr_kind         (s2h_rec_wr_kind),
      .ingress_rec_wr_addr         (s2h_rec_wr_addr),
      .ingress_rec_wr_length       (s2h_rec_wr_length),
      .ingress_rec_wr_first_be     (s2h_rec_wr_first_be),
      .ingress_rec_wr_last_be      (s2h_rec_wr_last_be),
      .ingress_rec_wr_tc           (s2h_rec_wr_tc),
      .ingress_rec_wr_attr         (s2h_rec_wr_attr),
      .ingress_release_valid       (s2h_release_valid),
      .ingress_release_ph          (s2h_release_ph),
      .ingress_release_pd          (s2h_release_pd),
      .arrival_count               (s2h_arrival_count),
      .retire_count                (s2h_retire_count),
      .return_arrival_count        (h2s_arrival_count),
      .return_retire_count         (h2s_retire_count),
      .egress_head_valid           (s2h_head_valid),
      .egress_head_addr            (s2h_head_addr),
      .egress_head_length          (s2h_head_length),
      .egress_head_first_be        (s2h_head_first_be),
      .egress_head_last_be         (s2h_head_last_be),
      .egress_head_tc              (s2h_head_tc),
      .egress_head_attr            (s2h_head_attr),
      .egress_head_row             (s2h_head_row),
      .egress_head_retire          (s2h_head_retire),
      .egress_head_discard         (s2h_head_discard),
      .egress_posted_idle          (host_posted_idle),
      .egress_flush                (s2h_flush),
      .egress_pay_rd_en            (s2h_pay_rd_en),
      .egress_pay_rd_row           (s2h_pay_rd_row),
      .egress_pay_rd_data          (s2h_pay_rd_data),
      .egress_doorbell_valid       (s2h_doorbell_valid),
      .egress_doorbell_bits        (s2h_doorbell_bits),
      .discard_valid               (s2h_discard_valid),
      .discard_count               (s2h_discard_count),
      .discard_cause_egress        (s2h_discard_cause_egress),
      .ingress_cfg_mps             (secure_cfg_mps),
      .ingress_cfg_bus             (secure_cfg_bus),
      .ingress_cfg_device          (secure_cfg_device),
      .egress_cfg_mrrs             (host_cfg_mrrs),
      .egress_cfg_bus_master_en    (host_cfg_bus_master_en),
      .egress_cfg_bus              (host_cfg_bus),
      .egress_cfg_device           (host_cfg_device),
      .containment                 (containment),
      .us_tick                     (us_tick),
      .time_us                     (time_us[`IPN_US_W-1:0]),
      .cpl_timeout_us              (cpl_timeout_us),
      .ingress_np_push_valid       (s2h_np_push_valid),
      .ingress_np_push_addr        (s2h_np_push_addr),
      .ingress_np_push_length      (s2h_np_push_length),
      .ingress_np_push_first_be    (s2h_np_push_first_be),
      .ingress_np_push_last_be     (s2h_np_push_last_be),
      .ingress_np_push_requester_id(s2h_np_push_requester_id),
      .ingress_np_push_tag         (s2h_np_push_tag),
      .ingress_np_push_tc          (s2h_np_push_tc),
      .ingress_np_push_attr        (s2h_np_push_attr),
      .ingress_np_push_stamp       (s2h_np_push_stamp),
      .ingress_np_push_window      (s2h_np_push_window),
      .ingress_np_push_epoch       (s2h_np_push_epoch),
      .ingress_np_release_valid    (s2h_np_release_valid),
      .egress_piece_valid          (s2h_piece_valid),
      .egress_piece_ready          (s2h_piece_ready),
      .egress_piece_addr           (s2h_piece_addr),
      .egress_piece_length         (s2h_piece_length),
      .egress_piece_first_be       (s2h_piece_first_be),
      .egress_piece_last_be        (s2h_piece_last_be),
      .egress_piece_tag            (s2h_piece_tag),
      .egress_piece_tc             (s2h_piece_tc),
      .egress_piece_attr           (s2h_piece_attr),
      .egress_cpl_beat_valid       (host_cpl_beat_valid),
      .egress_cpl_beat_sop         (host_cpl_beat_sop),
      .egress_cpl_beat_eop         (host_cpl_beat_eop),
      .egress_cpl_beat_data        (host_cpl_beat_data),
      .egress_cpl_beat_byte_valid  (host_cpl_beat_byte_valid),
      .egress_cpl_valid            (host_cpl_valid),
      .egress_cpl_header           (host_cpl_header),
      .egress_cpl_poisoned         (host_cpl_poisoned),
      .egress_cpl_malformed        (host_cpl_malformed),
      .egress_cpl_stamp            (host_cpl_stamp),
      .ingress_rcpl_valid          (s2h_rcpl_valid),
      .ingress_rcpl_ready          (s2h_rcpl_ready),
      .ingress_rcpl_status         (s2h_rcpl_status),
      .ingress_rcpl_byte_count     (s2h_rcpl_byte_count),
      .ingress_rcpl_lower_addr     (s2h_rcpl_lower_addr),
      .ingress_rcpl_requester_id   (s2h_rcpl_requester_id),
      .ingress_rcpl_tag            (s2h_rcpl_tag),
      .ingress_rcpl_tc             (s2h_rcpl_tc),
      .ingress_rcpl_attr           (s2h_rcpl_attr),
      .ingress_rcpl_length         (s2h_rcpl_length),
      .ingress_rcpl_row            (s2h_rcpl_row),
      .ingress_rcpl_dw             (s2h_rcpl_dw),
      .ingress_rcpl_poison         (s2h_rcpl_poison),
      .ingress_rcpl_data_credits   (s2h_rcpl_data_credits),
      .ingress_rcpl_sent           (s2h_rcpl_sent),
      .ingress_cbuf_rd_en          (s2h_cbuf_rd_en),
      .ingress_cbuf_rd_row         (s2h_cbuf_rd_row),
      .ingress_cbuf_rd_data        (s2h_cbuf_rd_data),
      .ev_cpl_valid                (s2h_ev_cpl_valid),
      .ev_cpl_err_type             (s2h_ev_cpl_err_type),
      .ev_cpl_reason               (s2h_ev_cpl_reason),
      .ev_cpl_header               (s2h_ev_cpl_header),
      .ev_cpl_epoch                (s2h_ev_cpl_epoch),
      .ev_timeout_valid            (s2h_ev_timeout_valid),
      .ev_timeout_header           (s2h_ev_timeout_header),
      .ev_timeout_epoch            (s2h_ev_timeout_epoch),
      .ev_abort_valid              (s2h_ev_abort_valid),
      .ev_abort_header             (s2h_ev_abort_header),
      .ev_abort_epoch              (s2h_ev_abort_epoch),
      .win_busy                    (s2h_win_busy),
      .empty                       (s2h_empty),
      .send_empty                  (s2h_send_empty)
  );

  // ------------------------------------------------------------------
  // Scratchpads
  if (DOORBELL_EN != 0) begin : g_scratchpad
    ipn_scratchpad u_scratchpad (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .host_scratch_wr_valid  (host_scratch_wr_valid),
        .host_scratch_wr_index  (host_scratch_wr_index),
        .host_scratch_wr_data   (host_scratch_wr_data),
        .host_scratch_wr_be     (host_scratch_wr_be),
        .secure_scratch_wr_valid(secure_scratch_wr_valid),
        .secure_scratch_wr_index(secure_scratch_wr_index),
        .secure_scratch_wr_data (secure_scratch_wr_data),
        .secure_scratch_wr_be   (secure_scratch_wr_be),
        .scratch_rd_data        (scratch_rd_data)
    );
  end else begin : g_no_scratchpad
    wire unused_scratch;

    assign unused_scratch = ^{
        host_scratch_wr_valid,
        host_scratch_wr_index,
        host_scratch_wr_data,
        host_scratch_wr_be,
        secure_scratch_wr_valid,
        secure_scratch_wr_index,
        secure_scratch_wr_data,
        secure_scratch_wr_be
    };

    assign scratch_rd_data = {(`IPN_SCRATCHPADS * 32) {1'b0}};
  end

  // ------------------------------------------------------------------
  // Control registers
  ipn_ctrl_regs #(
      .LUT_WINDOW_EN(LUT_WINDOW_EN),
      .DOORBELL_EN  (DOORBELL_EN),
      .READ_PATH_EN (READ_PATH_EN)
  ) u_ctrl_regs (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .s_axil_awaddr           (s_axil_awaddr),
      .s_axil_awprot           (s_axil_awprot),
      .s_axil_awvalid          (s_axil_awvalid),
      .s_axil_awready          (s_axil_awready),
      .s_axil_wdata            (s_axil_wdata),
      .s_axil_wstrb            (s_axil_wstrb),
      .s_axil_wvalid           (s_axil_wvalid),
      .s_axil_wready           (s_axil_wready),
      .s_axil_bresp            (s_axil_bresp),
      .s_axil_bvalid           (s_axil_bvalid),
      .s_axil_bready           (s_axil_bready),
      .s_axil_araddr           (s_axil_araddr),
      .s_axil_arprot           (s_axil_arprot),
      .s_axil_arvalid          (s_axil_arvalid),
      .s_axil_arready          (s_axil_arready),
      .s_axil_rdata            (s_axil_rdata),
      .s_axil_rresp            (s_axil_rresp),
      .s_axil_rvalid           (s_axil_rvalid),
      .s_axil_rready           (s_axil_rready),
      .live_epoch              (live_epoch),
      .host_dwin_enable        (host_dwin_enable),
      .host_dwin_allow_posted  (host_dwin_allow_posted),
      .host_dwin_allow_np      (host_dwin_allow_np),
      .host_dwin_size          (host_dwin_size),
      .host_dwin_target        (host_dwin_target),
      .secure_dwin_enable      (secure_dwin_enable),
      .secure_dwin_allow_posted(secure_dwin_allow_posted),
      .secure_dwin_allow_np    (secure_dwin_allow_np),
      .secure_dwin_size        (secure_dwin_size),
      .secure_dwin_target      (secure_dwin_target),
      .oneway_enable           (oneway_enable),
      .oneway_dir              (oneway_dir),
      .secure_range_enable     (secure_range_enable),
      .secure_range_base       (secure_range_base),
      .secure_range_limit      (secure_range_limit),
      .lock                    (lock),
      .host_lwin_enable        (host_lwin_enable),
      .host_lwin_allow_posted  (host_lwin_allow_posted),
      .host_lwin_allow_np      (host_lwin_allow_np),
      .host_lwin_size          (host_lwin_size),
      .secure_lwin_enable      (secure_lwin_enable),
      .secure_lwin_allow_posted(secure_lwin_allow_posted),
      .secure_lwin_allow_np    (secure_lwin_allow_np),
      .secure_lwin_size        (secure_lwin_size),
      .host_seg_lookup_en      (host_seg_lookup_en),
      .host_seg_lookup_addr    (host_seg_lookup_addr),
      .host_seg_lookup_valid   (host_seg_lookup_valid),
      .host_seg_lookup_target  (host_seg_lookup_target),
      .secure_seg_lookup_en    (secure_seg_lookup_en),
      .secure_seg_lookup_addr  (secure_seg_lookup_addr),
      .secure_seg_lookup_valid (secure_seg_lookup_valid),
      .secure_seg_lookup_target(secure_seg_lookup_target),
      .host_win_busy           (h2s_win_busy),
      .secure_win_busy         (s2h_win_busy),
      .host_hold               (host_hold),
      .secure_hold             (secure_hold),
      .h2s_reads_empty         (h2s_empty),
      .s2h_reads_empty         (s2h_empty),
      .to_host_send_empty      (s2h_send_empty),
      .to_secure_send_empty    (h2s_send_empty),
      .host_exit_ready         (host_exit_ready),
      .secure_exit_ready       (secure_exit_ready),
      .host_posted_filter      (host_posted_filter),
      .secure_posted_filter    (secure_posted_filter),
      .pacer_stop              (pacer_stop),
      .cpl_timeout_us          (cpl_timeout_us),
      .tick_div                (tick_div),
      .pacer_credits           (pacer_credits),
      .pacer_interval          (pacer_interval),
      .us_tick                 (us_tick),
      .time_us                 (time_us),
      .contain_mask            (contain_mask),
      .contain_exit            (contain_exit),
      .containment             (containment),
      .contain_cause           (contain_cause),
      .host_counters           (host_counters),
      .secure_counters         (secure_counters),
      .host_counter_clear      (host_counter_clear),
      .secure_counter_clear    (secure_counter_clear),
      .irq_events              (irq_events),
      .log_count               (log_count),
      .log_dropped             (log_dropped),
      .log_data                (log_data),
      .log_pop                 (log_pop),
      .irq                     (irq)
  );

  // ------------------------------------------------------------------
  // Errors, counters and containment
  ipn_err_contain #(
      .READ_PATH_EN(READ_PATH_EN)
  ) u_err_contain (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .host_rst_n              (host_logic_rst_n),
      .secure_rst_n            (secure_logic_rst_n),
      .host_ev_valid           (host_ev_valid),
      .host_ev_err_type        (host_ev_err_type),
      .host_ev_reason          (host_ev_reason),
      .host_ev_posted          (host_ev_posted),
      .host_ev_forwarded       (host_ev_forwarded),
      .host_ev_header          (host_ev_header),
      .host_ev_epoch           (host_ev_epoch),
      .secure_ev_valid         (secure_ev_valid),
      .secure_ev_err_type      (secure_ev_err_type),
      .secure_ev_reason        (secure_ev_reason),
      .secure_ev_posted        (secure_ev_posted),
      .secure_ev_forwarded     (secure_ev_forwarded),
      .secure_ev_header        (secure_ev_header),
      .secure_ev_epoch         (secure_ev_epoch),
      .host_cpl_valid          (host_cpl_valid),
      .host_cpl_header         (host_cpl_header),
      .host_cpl_malformed      (host_cpl_malformed),
      .secure_cpl_valid        (secure_cpl_valid),
      .secure_cpl_header       (secure_cpl_header),
      .secure_cpl_malformed    (secure_cpl_malformed),
      .host_ev_cpl_valid       (s2h_ev_cpl_valid),
      .host_ev_cpl_err_type    (s2h_ev_cpl_err_type),
      .host_ev_cpl_reason      (s2h_ev_cpl_reason),
      .host_ev_cpl_header      (s2h_ev_cpl_header),
      .host_ev_cpl_epoch       (s2h_ev_cpl_epoch),
      .host_ev_timeout_valid   (s2h_ev_timeout_valid),
      .host_ev_timeout_header  (s2h_ev_timeout_header),
      .host_ev_timeout_epoch   (s2h_ev_timeout_epoch),
      .host_ev_abort_valid     (h2s_ev_abort_valid),
      .host_ev_abort_header    (h2s_ev_abort_header),
      .host_ev_abort_epoch     (h2s_ev_abort_epoch),
      .secure_ev_cpl_valid     (h2s_ev_cpl_valid),
      .secure_ev_cpl_err_type  (h2s_ev_cpl_err_type),
      .secure_ev_cpl_reason    (h2s_ev_cpl_reason),
      .secure_ev_cpl_header    (h2s_ev_cpl_header),
      .secure_ev_cpl_epoch     (h2s_ev_cpl_epoch),
      .secure_ev_timeout_valid (h2s_ev_timeout_valid),
      .secure_ev_timeout_header(h2s_ev_timeout_header),
      .secure_ev_timeout_epoch (h2s_ev_timeout_epoch),
      .secure_ev_abort_valid   (s2h_ev_abort_valid),
      .secure_ev_abort_header  (s2h_ev_abort_header),
      .secure_ev_abort_epoch   (s2h_ev_abort_epoch),
      .h2s_discard_valid       (h2s_discard_valid),
      .h2s_discard_count       (h2s_discard_count),
      .h2s_discard_cause_egress(h2s_discard_cause_egress),
      .s2h_discard_valid       (s2h_discard_valid),
      .s2h_discard_count       (s2h_discard_count),
      .s2h_discard_cause_egress(s2h_discard_cause_egress),
      .host_bme_discard        (host_bme_discard),
      .secure_bme_discard      (secure_bme_discard),
      .live_epoch              (live_epoch),
      .contain_mask            (contain_mask),
      .contain_exit            (contain_exit),
      .host_counter_clear      (host_counter_clear),
      .secure_counter_clear    (secure_counter_clear),
      .m_host_err_valid        (m_host_err_valid),
      .m_host_err_ready        (m_host_err_ready),
      .m_host_err_type         (m_host_err_type),
      .m_host_err_header       (m_host_err_header),
      .m_secure_err_valid      (m_secure_err_valid),
      .m_secure_err_ready      (m_secure_err_ready),
      .m_secure_err_type       (m_secure_err_type),
      .m_secure_err_header     (m_secure_err_header),
      .host_rec_valid          (host_rec_valid),
      .host_rec_header         (host_rec_header),
      .host_rec_reason         (host_rec_reason),
      .host_rec_err_type       (host_rec_err_type),
      .host_rec_epoch          (host_rec_epoch),
      .host_rec_posted         (host_rec_posted),
      .secure_rec_valid        (secure_rec_valid),
      .secure_rec_header       (secure_rec_header),
      .secure_rec_reason       (secure_rec_reason),
      .secure_rec_err_type     (secure_rec_err_type),
      .secure_rec_epoch        (secure_rec_epoch),
      .secure_rec_posted       (secure_rec_posted),
      .slow_rec_valid          (slow_rec_valid),
      .slow_rec_ready          (slow_rec_ready),
      .slow_rec_header         (slow_rec_header),
      .slow_rec_reason         (slow_rec_reason),
      .slow_rec_err_type       (slow_rec_err_type),
      .slow_rec_port           (slow_rec_port),
      .slow_rec_epoch          (slow_rec_epoch),
      .slow_rec_posted         (slow_rec_posted),
      .rec_lost_count          (rec_lost_count),
      .log_written             (log_written),
      .log_drop_event          (log_drop_event),
      .containment             (containment),
      .contain_cause           (contain_cause),
      .host_counters           (host_counters),
      .secure_counters         (secure_counters),
      .host_drop_count         (host_drop_count),
      .secure_drop_count       (secure_drop_count),
      .irq_events              (irq_events)
  );

  // ------------------------------------------------------------------
  // Audit log
  ipn_audit_log u_audit_log (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_rec_valid     (host_rec_valid),
      .host_rec_header    (host_rec_header),
      .host_rec_reason    (host_rec_reason),
      .host_rec_err_type  (host_rec_err_type),
      .host_rec_epoch     (host_rec_epoch),
      .host_rec_posted    (host_rec_posted),
      .secure_rec_valid   (secure_rec_valid),
      .secure_rec_header  (secure_rec_header),
      .secure_rec_reason  (secure_rec_reason),
      .secure_rec_err_type(secure_rec_err_type),
      .secure_rec_epoch   (secure_rec_epoch),
      .secure_rec_posted  (secure_rec_posted),
      .slow_rec_valid     (slow_rec_valid),
      .slow_rec_ready     (slow_rec_ready),
      .slow_rec_header    (slow_rec_header),
      .slow_rec_reason    (slow_rec_reason),
      .slow_rec_err_type  (slow_rec_err_type),
      .slow_rec_port      (slow_rec_port),
      .slow_rec_epoch     (slow_rec_epoch),
      .slow_rec_posted    (slow_rec_posted),
      .rec_lost_count     (rec_lost_count),
      .time_us            (time_us),
      .log_count          (log_count),
      .log_dropped        (log_dropped),
      .log_data           (log_data),
      .log_pop            (log_pop),
      .log_written        (log_written),
      .log_drop_event     (log_drop_event)
  );

endmodule
