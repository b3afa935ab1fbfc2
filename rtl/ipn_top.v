// Ipatinga-NTB top level.
// Two PCIe endpoint ports (host and secure) are joined at their transaction layer. Each
// port (ipn_port) holds its ingress and egress units, each direction (ipn_dir) the queues
// and the read path between the two ports. The control registers, the error unit, the
// scratchpads and the audit log serve both. Signals that come in pairs are arrays indexed
// by port, and a direction takes the index of the port it leaves, so one generate loop
// wires both sides.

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
    input wire                     host_cfg_ext_tag_en,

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
    input wire                     secure_cfg_ext_tag_en,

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

  localparam integer Ports = 2;
  localparam integer Host = `IPN_SIDE_ID_HOST;
  localparam integer Secure = `IPN_SIDE_ID_SECURE;

  // Directions are numbered by their ingress port
  localparam integer H2s = Host;
  localparam integer S2h = Secure;

  // Resets
  wire port_rst_n [0:Ports-1];
  wire logic_rst_n[0:Ports-1];

  assign port_rst_n[Host]   = host_rst_n;
  assign port_rst_n[Secure] = secure_rst_n;

  // Top-level ports as arrays by port

  // RX stream
  wire [   `IPN_DATA_W-1:0] s_rx_data      [0:Ports-1];
  wire                      s_rx_valid     [0:Ports-1];
  wire                      s_rx_ready     [0:Ports-1];
  wire                      s_rx_sop       [0:Ports-1];
  wire                      s_rx_eop       [0:Ports-1];
  wire [     `IPN_BV_W-1:0] s_rx_byte_valid[0:Ports-1];
  wire [`IPN_BAR_HIT_W-1:0] s_rx_bar_hit   [0:Ports-1];
  wire                      s_rx_poison    [0:Ports-1];

  assign s_rx_data[Host] = s_host_rx_data;
  assign s_rx_data[Secure] = s_secure_rx_data;
  assign s_rx_valid[Host] = s_host_rx_valid;
  assign s_rx_valid[Secure] = s_secure_rx_valid;
  assign s_host_rx_ready = s_rx_ready[Host];
  assign s_secure_rx_ready = s_rx_ready[Secure];
  assign s_rx_sop[Host] = s_host_rx_sop;
  assign s_rx_sop[Secure] = s_secure_rx_sop;
  assign s_rx_eop[Host] = s_host_rx_eop;
  assign s_rx_eop[Secure] = s_secure_rx_eop;
  assign s_rx_byte_valid[Host] = s_host_rx_byte_valid;
  assign s_rx_byte_valid[Secure] = s_secure_rx_byte_valid;
  assign s_rx_bar_hit[Host] = s_host_rx_bar_hit;
  assign s_rx_bar_hit[Secure] = s_secure_rx_bar_hit;
  assign s_rx_poison[Host] = s_host_rx_poison;
  assign s_rx_poison[Secure] = s_secure_rx_poison;

  // TX stream
  wire [`IPN_DATA_W-1:0] m_tx_data[0:Ports-1];
  wire m_tx_valid[0:Ports-1];
  wire m_tx_ready[0:Ports-1];
  wire m_tx_sop[0:Ports-1];
  wire m_tx_eop[0:Ports-1];
  wire [`IPN_BV_W-1:0] m_tx_byte_valid[0:Ports-1];
  wire m_tx_poison[0:Ports-1];

  assign m_host_tx_data = m_tx_data[Host];
  assign m_secure_tx_data = m_tx_data[Secure];
  assign m_host_tx_valid = m_tx_valid[Host];
  assign m_secure_tx_valid = m_tx_valid[Secure];
  assign m_tx_ready[Host] = m_host_tx_ready;
  assign m_tx_ready[Secure] = m_secure_tx_ready;
  assign m_host_tx_sop = m_tx_sop[Host];
  assign m_secure_tx_sop = m_tx_sop[Secure];
  assign m_host_tx_eop = m_tx_eop[Host];
  assign m_secure_tx_eop = m_tx_eop[Secure];
  assign m_host_tx_byte_valid = m_tx_byte_valid[Host];
  assign m_secure_tx_byte_valid = m_tx_byte_valid[Secure];
  assign m_host_tx_poison = m_tx_poison[Host];
  assign m_secure_tx_poison = m_tx_poison[Secure];

  // Partner credits
  wire [  `IPN_HDR_CRED_W-1:0] partner_ph_limit  [0:Ports-1];
  wire [ `IPN_DATA_CRED_W-1:0] partner_pd_limit  [0:Ports-1];
  wire [  `IPN_HDR_CRED_W-1:0] partner_nph_limit [0:Ports-1];
  wire [ `IPN_DATA_CRED_W-1:0] partner_npd_limit [0:Ports-1];
  wire [  `IPN_HDR_CRED_W-1:0] partner_cplh_limit[0:Ports-1];
  wire [ `IPN_DATA_CRED_W-1:0] partner_cpld_limit[0:Ports-1];
  wire [`IPN_CRED_CLASSES-1:0] partner_infinite  [0:Ports-1];

  assign partner_ph_limit[Host] = host_partner_ph_limit;
  assign partner_ph_limit[Secure] = secure_partner_ph_limit;
  assign partner_pd_limit[Host] = host_partner_pd_limit;
  assign partner_pd_limit[Secure] = secure_partner_pd_limit;
  assign partner_nph_limit[Host] = host_partner_nph_limit;
  assign partner_nph_limit[Secure] = secure_partner_nph_limit;
  assign partner_npd_limit[Host] = host_partner_npd_limit;
  assign partner_npd_limit[Secure] = secure_partner_npd_limit;
  assign partner_cplh_limit[Host] = host_partner_cplh_limit;
  assign partner_cplh_limit[Secure] = secure_partner_cplh_limit;
  assign partner_cpld_limit[Host] = host_partner_cpld_limit;
  assign partner_cpld_limit[Secure] = secure_partner_cpld_limit;
  assign partner_infinite[Host] = host_partner_infinite;
  assign partner_infinite[Secure] = secure_partner_infinite;

  // Receive releases and initial credits
  wire [`IPN_REL_HDR_W-1:0] rx_release_ph[0:Ports-1];
  wire [`IPN_REL_DATA_W-1:0] rx_release_pd[0:Ports-1];
  wire [`IPN_REL_HDR_W-1:0] rx_release_nph[0:Ports-1];
  wire [`IPN_REL_DATA_W-1:0] rx_release_npd[0:Ports-1];
  wire [`IPN_HDR_CRED_W-1:0] rx_init_ph[0:Ports-1];
  wire [`IPN_DATA_CRED_W-1:0] rx_init_pd[0:Ports-1];
  wire [`IPN_HDR_CRED_W-1:0] rx_init_nph[0:Ports-1];
  wire [`IPN_DATA_CRED_W-1:0] rx_init_npd[0:Ports-1];
  wire [`IPN_HDR_CRED_W-1:0] rx_init_cplh[0:Ports-1];
  wire [`IPN_DATA_CRED_W-1:0] rx_init_cpld[0:Ports-1];

  assign host_rx_release_ph = rx_release_ph[Host];
  assign secure_rx_release_ph = rx_release_ph[Secure];
  assign host_rx_release_pd = rx_release_pd[Host];
  assign secure_rx_release_pd = rx_release_pd[Secure];
  assign host_rx_release_nph = rx_release_nph[Host];
  assign secure_rx_release_nph = rx_release_nph[Secure];
  assign host_rx_release_npd = rx_release_npd[Host];
  assign secure_rx_release_npd = rx_release_npd[Secure];
  assign host_rx_init_ph = rx_init_ph[Host];
  assign secure_rx_init_ph = rx_init_ph[Secure];
  assign host_rx_init_pd = rx_init_pd[Host];
  assign secure_rx_init_pd = rx_init_pd[Secure];
  assign host_rx_init_nph = rx_init_nph[Host];
  assign secure_rx_init_nph = rx_init_nph[Secure];
  assign host_rx_init_npd = rx_init_npd[Host];
  assign secure_rx_init_npd = rx_init_npd[Secure];
  assign host_rx_init_cplh = rx_init_cplh[Host];
  assign secure_rx_init_cplh = rx_init_cplh[Secure];
  assign host_rx_init_cpld = rx_init_cpld[Host];
  assign secure_rx_init_cpld = rx_init_cpld[Secure];

  // Config shadow
  wire [   `IPN_BUS_W-1:0] cfg_bus [0:Ports-1];
  wire [`IPN_DEVICE_W-1:0] cfg_device [0:Ports-1];
  wire [  `IPN_ADDR_W-1:0] cfg_bar2_base [0:Ports-1];
  wire [  `IPN_ADDR_W-1:0] cfg_bar4_base [0:Ports-1];
  wire [   `IPN_MPS_W-1:0] cfg_mps [0:Ports-1];
  wire [   `IPN_MPS_W-1:0] cfg_mrrs [0:Ports-1];
  wire cfg_bus_master_en [0:Ports-1];
  wire cfg_msix_en [0:Ports-1];
  wire cfg_msix_mask [0:Ports-1];
  wire cfg_ext_tag_en [0:Ports-1];

  assign cfg_bus[Host] = host_cfg_bus;
  assign cfg_bus[Secure] = secure_cfg_bus;
  assign cfg_device[Host] = host_cfg_device;
  assign cfg_device[Secure] = secure_cfg_device;
  assign cfg_bar2_base[Host] = host_cfg_bar2_base;
  assign cfg_bar2_base[Secure] = secure_cfg_bar2_base;
  assign cfg_bar4_base[Host] = host_cfg_bar4_base;
  assign cfg_bar4_base[Secure] = secure_cfg_bar4_base;
  assign cfg_mps[Host] = host_cfg_mps;
  assign cfg_mps[Secure] = secure_cfg_mps;
  assign cfg_mrrs[Host] = host_cfg_mrrs;
  assign cfg_mrrs[Secure] = secure_cfg_mrrs;
  assign cfg_bus_master_en[Host] = host_cfg_bus_master_en;
  assign cfg_bus_master_en[Secure] = secure_cfg_bus_master_en;
  assign cfg_msix_en[Host] = host_cfg_msix_en;
  assign cfg_msix_en[Secure] = secure_cfg_msix_en;
  assign cfg_msix_mask[Host] = host_cfg_msix_mask;
  assign cfg_msix_mask[Secure] = secure_cfg_msix_mask;
  assign cfg_ext_tag_en[Host] = host_cfg_ext_tag_en;
  assign cfg_ext_tag_en[Secure] = secure_cfg_ext_tag_en;

  // Live configuration
  wire                                        live_epoch;
  wire [                                 1:0] dwin_enable          [0:Ports-1];
  wire [                                 1:0] dwin_allow_posted    [0:Ports-1];
  wire [                                 1:0] dwin_allow_np        [0:Ports-1];
  wire [               2*`IPN_WIN_SIZE_W-1:0] dwin_size            [0:Ports-1];
  wire [                   2*`IPN_ADDR_W-1:0] dwin_target          [0:Ports-1];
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
  wire [                                31:0] drop_count           [0:Ports-1];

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

  // Ports toward the error unit and scratchpads
  wire                                        ev_valid             [0:Ports-1];
  wire [                 `IPN_ERR_TYPE_W-1:0] ev_err_type          [0:Ports-1];
  wire [                   `IPN_REASON_W-1:0] ev_reason            [0:Ports-1];
  wire                                        ev_posted            [0:Ports-1];
  wire                                        ev_forwarded         [0:Ports-1];
  wire [                      `IPN_HDR_W-1:0] ev_header            [0:Ports-1];
  wire                                        ev_epoch             [0:Ports-1];
  wire                                        bme_discard          [0:Ports-1];
  wire                                        cpl_valid            [0:Ports-1];
  wire [                      `IPN_HDR_W-1:0] cpl_header           [0:Ports-1];
  wire                                        cpl_poisoned         [0:Ports-1];
  wire                                        cpl_malformed        [0:Ports-1];
  wire [                      `IPN_SEQ_W-1:0] cpl_stamp            [0:Ports-1];
  wire                                        cpl_beat_valid       [0:Ports-1];
  wire                                        cpl_beat_sop         [0:Ports-1];
  wire                                        cpl_beat_eop         [0:Ports-1];
  wire [                     `IPN_DATA_W-1:0] cpl_beat_data        [0:Ports-1];
  wire [                       `IPN_BV_W-1:0] cpl_beat_byte_valid  [0:Ports-1];
  wire                                        scratch_wr_valid     [0:Ports-1];
  wire [        $clog2(`IPN_SCRATCHPADS)-1:0] scratch_wr_index     [0:Ports-1];
  wire [                                63:0] scratch_wr_data      [0:Ports-1];
  wire [                                 7:0] scratch_wr_be        [0:Ports-1];

  // Directions, indexed by their ingress port
  wire [                      `IPN_SEQ_W-1:0] arrival_count        [0:Ports-1];
  wire [                      `IPN_SEQ_W-1:0] retire_count         [0:Ports-1];
  wire                                        discard_valid        [0:Ports-1];
  wire [                                 6:0] discard_count        [0:Ports-1];
  wire                                        discard_cause_egress [0:Ports-1];
  wire                                        ev_cpl_valid         [0:Ports-1];
  wire [                 `IPN_ERR_TYPE_W-1:0] ev_cpl_err_type      [0:Ports-1];
  wire [                   `IPN_REASON_W-1:0] ev_cpl_reason        [0:Ports-1];
  wire [                      `IPN_HDR_W-1:0] ev_cpl_header        [0:Ports-1];
  wire                                        ev_cpl_epoch         [0:Ports-1];
  wire                                        ev_timeout_valid     [0:Ports-1];
  wire [                      `IPN_HDR_W-1:0] ev_timeout_header    [0:Ports-1];
  wire                                        ev_timeout_epoch     [0:Ports-1];
  wire                                        ev_abort_valid       [0:Ports-1];
  wire [                      `IPN_HDR_W-1:0] ev_abort_header      [0:Ports-1];
  wire                                        ev_abort_epoch       [0:Ports-1];
  wire [                    `IPN_WINDOWS-1:0] win_busy             [0:Ports-1];
  wire                                        reads_empty          [0:Ports-1];
  wire                                        alloc_valid          [0:Ports-1];
  wire                                        alloc_sender         [0:Ports-1];
  wire [                 `IPN_MAX_ROWS_W-1:0] alloc_rows           [0:Ports-1];
  wire [            `IPN_TLP_DATA_CRED_W-1:0] alloc_data_credits   [0:Ports-1];
  wire                                        alloc_ok             [0:Ports-1];
  wire [                      `IPN_SEQ_W-1:0] alloc_seq            [0:Ports-1];
  wire [                   `IPN_PQ_ROW_W-1:0] alloc_row            [0:Ports-1];
  wire                                        pay_wr_valid         [0:Ports-1];
  wire [                   `IPN_PQ_ROW_W-1:0] pay_wr_row           [0:Ports-1];
  wire [                     `IPN_DATA_W-1:0] pay_wr_data          [0:Ports-1];
  wire                                        rec_wr_valid         [0:Ports-1];
  wire [                      `IPN_SEQ_W-1:0] rec_wr_seq           [0:Ports-1];
  wire [                `IPN_PREC_KIND_W-1:0] rec_wr_kind          [0:Ports-1];
  wire [                     `IPN_ADDR_W-1:0] rec_wr_addr          [0:Ports-1];
  wire [                      `IPN_LEN_W-1:0] rec_wr_length        [0:Ports-1];
  wire [                       `IPN_BE_W-1:0] rec_wr_first_be      [0:Ports-1];
  wire [                       `IPN_BE_W-1:0] rec_wr_last_be       [0:Ports-1];
  wire [                       `IPN_TC_W-1:0] rec_wr_tc            [0:Ports-1];
  wire [                     `IPN_ATTR_W-1:0] rec_wr_attr          [0:Ports-1];
  wire [              `IPN_BAR0_OFFSET_W-3:0] rec_wr_offset        [0:Ports-1];
  wire                                        register_valid       [0:Ports-1];
  wire [              `IPN_BAR0_OFFSET_W-3:0] register_offset      [0:Ports-1];
  wire [                                63:0] register_data        [0:Ports-1];
  wire [                                 7:0] register_be          [0:Ports-1];
  wire                                        registers_pending    [0:Ports-1];
  wire                                        registers_walk       [0:Ports-1];
  wire                                        records_clear        [0:Ports-1];
  wire                                        bar0_write_pending   [0:Ports-1];
  wire                                        release_valid        [0:Ports-1];
  wire                                        release_retired      [0:Ports-1];
  wire [                  `IPN_REL_HDR_W-1:0] retired_ph           [0:Ports-1];
  wire [                 `IPN_REL_DATA_W-1:0] retired_pd           [0:Ports-1];
  wire [                  `IPN_REL_HDR_W-1:0] quiet_ph             [0:Ports-1];
  wire [                 `IPN_REL_DATA_W-1:0] quiet_pd             [0:Ports-1];
  wire                                        np_push_valid        [0:Ports-1];
  wire [                     `IPN_ADDR_W-1:0] np_push_addr         [0:Ports-1];
  wire [                      `IPN_LEN_W-1:0] np_push_length       [0:Ports-1];
  wire [                       `IPN_BE_W-1:0] np_push_first_be     [0:Ports-1];
  wire [                       `IPN_BE_W-1:0] np_push_last_be      [0:Ports-1];
  wire [                      `IPN_RID_W-1:0] np_push_requester_id [0:Ports-1];
  wire [                  `IPN_REQ_TAG_W-1:0] np_push_tag          [0:Ports-1];
  wire [                       `IPN_TC_W-1:0] np_push_tc           [0:Ports-1];
  wire [                     `IPN_ATTR_W-1:0] np_push_attr         [0:Ports-1];
  wire [                      `IPN_SEQ_W-1:0] np_push_stamp        [0:Ports-1];
  wire                                        np_push_window       [0:Ports-1];
  wire                                        np_push_epoch        [0:Ports-1];
  wire                                        np_release_valid     [0:Ports-1];
  wire                                        rcpl_valid           [0:Ports-1];
  wire                                        rcpl_ready           [0:Ports-1];
  wire [               `IPN_CPL_STATUS_W-1:0] rcpl_status          [0:Ports-1];
  wire [                     `IPN_BCNT_W-1:0] rcpl_byte_count      [0:Ports-1];
  wire [                    `IPN_LADDR_W-1:0] rcpl_lower_addr      [0:Ports-1];
  wire [                      `IPN_RID_W-1:0] rcpl_requester_id    [0:Ports-1];
  wire [                  `IPN_REQ_TAG_W-1:0] rcpl_tag             [0:Ports-1];
  wire [                       `IPN_TC_W-1:0] rcpl_tc              [0:Ports-1];
  wire [                     `IPN_ATTR_W-1:0] rcpl_attr            [0:Ports-1];
  wire [                 `IPN_RCPL_LEN_W-1:0] rcpl_length          [0:Ports-1];
  wire [                 `IPN_CBUF_ROW_W-1:0] rcpl_row             [0:Ports-1];
  wire [                  `IPN_DW_LANE_W-1:0] rcpl_dw              [0:Ports-1];
  wire                                        rcpl_poison          [0:Ports-1];
  wire [           `IPN_RCPL_DATA_CRED_W-1:0] rcpl_data_credits    [0:Ports-1];
  wire                                        rcpl_sent            [0:Ports-1];
  wire                                        cbuf_rd_en           [0:Ports-1];
  wire [                 `IPN_CBUF_ROW_W-1:0] cbuf_rd_row          [0:Ports-1];
  wire [                     `IPN_DATA_W-1:0] cbuf_rd_data         [0:Ports-1];
  wire                                        head_valid           [0:Ports-1];
  wire [                     `IPN_ADDR_W-1:0] head_addr            [0:Ports-1];
  wire [                      `IPN_LEN_W-1:0] head_length          [0:Ports-1];
  wire [                       `IPN_BE_W-1:0] head_first_be        [0:Ports-1];
  wire [                       `IPN_BE_W-1:0] head_last_be         [0:Ports-1];
  wire [                       `IPN_TC_W-1:0] head_tc              [0:Ports-1];
  wire [                     `IPN_ATTR_W-1:0] head_attr            [0:Ports-1];
  wire [                   `IPN_PQ_ROW_W-1:0] head_row             [0:Ports-1];
  wire                                        head_retire          [0:Ports-1];
  wire                                        head_discard         [0:Ports-1];
  wire                                        head_started         [0:Ports-1];
  wire                                        flush                [0:Ports-1];
  wire                                        pay_rd_en            [0:Ports-1];
  wire [                   `IPN_PQ_ROW_W-1:0] pay_rd_row           [0:Ports-1];
  wire [                     `IPN_DATA_W-1:0] pay_rd_data          [0:Ports-1];
  wire                                        doorbell_valid       [0:Ports-1];
  wire [                  `IPN_DOORBELLS-1:0] doorbell_bits        [0:Ports-1];
  wire                                        piece_valid          [0:Ports-1];
  wire                                        piece_ready          [0:Ports-1];
  wire [                     `IPN_ADDR_W-1:0] piece_addr           [0:Ports-1];
  wire [                      `IPN_LEN_W-1:0] piece_length         [0:Ports-1];
  wire [                       `IPN_BE_W-1:0] piece_first_be       [0:Ports-1];
  wire [                       `IPN_BE_W-1:0] piece_last_be        [0:Ports-1];
  wire [                      `IPN_TAG_W-1:0] piece_tag            [0:Ports-1];
  wire [                       `IPN_TC_W-1:0] piece_tc             [0:Ports-1];
  wire [                     `IPN_ATTR_W-1:0] piece_attr           [0:Ports-1];

  // BAR0 hits come from the controllers, so the BAR0 bases are not needed
  wire                                        unused_later;

  assign unused_later = ^{host_cfg_bar0_base, secure_cfg_bar0_base, tick_div};

  // One-way entry and exit
  wire                         posted_filter    [0:Ports-1];
  wire                         pacer_stop;
  wire                         exit_ready       [0:Ports-1];
  wire                         send_empty       [0:Ports-1];
  wire                         sender_quiet     [0:Ports-1];
  wire                         others_quiet     [0:Ports-1];
  wire                         rx_hold          [0:Ports-1];
  wire                         posted_idle      [0:Ports-1];

  // Commit hold and the lookup-table windows
  wire [     `IPN_WINDOWS-1:0] hold             [0:Ports-1];
  wire [                  1:0] lwin_enable      [0:Ports-1];
  wire [                  1:0] lwin_allow_posted[0:Ports-1];
  wire [                  1:0] lwin_allow_np    [0:Ports-1];
  wire [2*`IPN_WIN_SIZE_W-1:0] lwin_size        [0:Ports-1];
  wire                         seg_lookup_en    [0:Ports-1];
  wire [  `IPN_SEG_ADDR_W-1:0] seg_lookup_addr  [0:Ports-1];
  wire                         seg_lookup_valid [0:Ports-1];
  wire [`IPN_SEG_TARGET_W-1:0] seg_lookup_target[0:Ports-1];

  // ------------------------------------------------------------------
  // Ports, and the direction each port sends into
  genvar side;
  generate
    for (side = 0; side < Ports; side = side + 1) begin : g_side
      localparam integer Far = Ports - 1 - side;

      assign logic_rst_n[side] = rst_n & port_rst_n[side];

      // An entry that makes this port the sender flips once the queue toward it holds
      // nothing, neither port has a register record queued or on its way, and no BAR0
      // write of this port can still be decided under the old live set
      assign others_quiet[side] = send_empty[Far] & ~registers_pending[Far];
      assign sender_quiet[side] = others_quiet[side] & ~registers_pending[side] &
          ~bar0_write_pending[side];

      ipn_port #(
          .SIDE         (side),
          .LUT_WINDOW_EN(LUT_WINDOW_EN),
          .DOORBELL_EN  (DOORBELL_EN),
          .READ_PATH_EN (READ_PATH_EN)
      ) u_port (
          .clk                          (clk),
          .rst_n                        (logic_rst_n[side]),
          .partner_rst_n                (logic_rst_n[Far]),
          .s_rx_data                    (s_rx_data[side]),
          .s_rx_valid                   (s_rx_valid[side]),
          .s_rx_ready                   (s_rx_ready[side]),
          .s_rx_sop                     (s_rx_sop[side]),
          .s_rx_eop                     (s_rx_eop[side]),
          .s_rx_byte_valid              (s_rx_byte_valid[side]),
          .s_rx_bar_hit                 (s_rx_bar_hit[side]),
          .s_rx_poison                  (s_rx_poison[side]),
          .m_tx_data                    (m_tx_data[side]),
          .m_tx_valid                   (m_tx_valid[side]),
          .m_tx_ready                   (m_tx_ready[side]),
          .m_tx_sop                     (m_tx_sop[side]),
          .m_tx_eop                     (m_tx_eop[side]),
          .m_tx_byte_valid              (m_tx_byte_valid[side]),
          .m_tx_poison                  (m_tx_poison[side]),
          .partner_ph_limit             (partner_ph_limit[side]),
          .partner_pd_limit             (partner_pd_limit[side]),
          .partner_nph_limit            (partner_nph_limit[side]),
          .partner_npd_limit            (partner_npd_limit[side]),
          .partner_cplh_limit           (partner_cplh_limit[side]),
          .partner_cpld_limit           (partner_cpld_limit[side]),
          .partner_infinite             (partner_infinite[side]),
          .rx_release_ph                (rx_release_ph[side]),
          .rx_release_pd                (rx_release_pd[side]),
          .rx_release_nph               (rx_release_nph[side]),
          .rx_release_npd               (rx_release_npd[side]),
          .rx_init_ph                   (rx_init_ph[side]),
          .rx_init_pd                   (rx_init_pd[side]),
          .rx_init_nph                  (rx_init_nph[side]),
          .rx_init_npd                  (rx_init_npd[side]),
          .rx_init_cplh                 (rx_init_cplh[side]),
          .rx_init_cpld                 (rx_init_cpld[side]),
          .cfg_bus                      (cfg_bus[side]),
          .cfg_device                   (cfg_device[side]),
          .cfg_bar2_base                (cfg_bar2_base[side]),
          .cfg_bar4_base                (cfg_bar4_base[side]),
          .cfg_mps                      (cfg_mps[side]),
          .cfg_bus_master_en            (cfg_bus_master_en[side]),
          .cfg_msix_en                  (cfg_msix_en[side]),
          .cfg_msix_mask                (cfg_msix_mask[side]),
          .partner_bus_master_en        (cfg_bus_master_en[Far]),
          .live_epoch                   (live_epoch),
          .dwin_enable                  (dwin_enable[side]),
          .dwin_allow_posted            (dwin_allow_posted[side]),
          .dwin_allow_np                (dwin_allow_np[side]),
          .dwin_size                    (dwin_size[side]),
          .dwin_target                  (dwin_target[side]),
          .lwin_enable                  (lwin_enable[side]),
          .lwin_allow_posted            (lwin_allow_posted[side]),
          .lwin_allow_np                (lwin_allow_np[side]),
          .lwin_size                    (lwin_size[side]),
          .np_hold                      (hold[side]),
          .seg_lookup_en                (seg_lookup_en[side]),
          .seg_lookup_addr              (seg_lookup_addr[side]),
          .seg_lookup_valid             (seg_lookup_valid[side]),
          .seg_lookup_target            (seg_lookup_target[side]),
          .oneway_enable                (oneway_enable),
          .oneway_dir                   (oneway_dir),
          .secure_range_enable          (secure_range_enable),
          .secure_range_base            (secure_range_base),
          .secure_range_limit           (secure_range_limit),
          .lock                         (lock),
          .containment                  (containment),
          .posted_filter                (posted_filter[side]),
          .peer_posted_filter           (posted_filter[Far]),
          .pacer_stop                   (pacer_stop),
          .rx_hold                      (rx_hold[side]),
          .pacer_credits                (pacer_credits),
          .pacer_interval               (pacer_interval),
          .exit_ready                   (exit_ready[side]),
          .ev_valid                     (ev_valid[side]),
          .ev_err_type                  (ev_err_type[side]),
          .ev_reason                    (ev_reason[side]),
          .ev_posted                    (ev_posted[side]),
          .ev_forwarded                 (ev_forwarded[side]),
          .ev_header                    (ev_header[side]),
          .ev_epoch                     (ev_epoch[side]),
          .bme_discard                  (bme_discard[side]),
          .drop_count                   (drop_count[side]),
          .cpl_valid                    (cpl_valid[side]),
          .cpl_header                   (cpl_header[side]),
          .cpl_poisoned                 (cpl_poisoned[side]),
          .cpl_malformed                (cpl_malformed[side]),
          .cpl_stamp                    (cpl_stamp[side]),
          .cpl_beat_valid               (cpl_beat_valid[side]),
          .cpl_beat_sop                 (cpl_beat_sop[side]),
          .cpl_beat_eop                 (cpl_beat_eop[side]),
          .cpl_beat_data                (cpl_beat_data[side]),
          .cpl_beat_byte_valid          (cpl_beat_byte_valid[side]),
          .scratch_wr_valid             (scratch_wr_valid[side]),
          .scratch_wr_index             (scratch_wr_index[side]),
          .scratch_wr_data              (scratch_wr_data[side]),
          .scratch_wr_be                (scratch_wr_be[side]),
          .scratch_rd_data              (scratch_rd_data),
          .outbound_alloc_valid         (alloc_valid[side]),
          .outbound_alloc_sender        (alloc_sender[side]),
          .outbound_alloc_rows          (alloc_rows[side]),
          .outbound_alloc_data_credits  (alloc_data_credits[side]),
          .outbound_alloc_ok            (alloc_ok[side]),
          .outbound_alloc_seq           (alloc_seq[side]),
          .outbound_alloc_row           (alloc_row[side]),
          .outbound_arrival_count       (arrival_count[side]),
          .outbound_pay_wr_valid        (pay_wr_valid[side]),
          .outbound_pay_wr_row          (pay_wr_row[side]),
          .outbound_pay_wr_data         (pay_wr_data[side]),
          .outbound_rec_wr_valid        (rec_wr_valid[side]),
          .outbound_rec_wr_seq          (rec_wr_seq[side]),
          .outbound_rec_wr_kind         (rec_wr_kind[side]),
          .outbound_rec_wr_addr         (rec_wr_addr[side]),
          .outbound_rec_wr_length       (rec_wr_length[side]),
          .outbound_rec_wr_first_be     (rec_wr_first_be[side]),
          .outbound_rec_wr_last_be      (rec_wr_last_be[side]),
          .outbound_rec_wr_tc           (rec_wr_tc[side]),
          .outbound_rec_wr_attr         (rec_wr_attr[side]),
          .outbound_rec_wr_offset       (rec_wr_offset[side]),
          .outbound_release_valid       (release_valid[side]),
          .outbound_release_retired     (release_retired[side]),
          .outbound_retired_ph          (retired_ph[side]),
          .outbound_retired_pd          (retired_pd[side]),
          .outbound_quiet_ph            (quiet_ph[side]),
          .outbound_quiet_pd            (quiet_pd[side]),
          .outbound_reg_wr_valid        (register_valid[side]),
          .outbound_reg_wr_offset       (register_offset[side]),
          .outbound_reg_wr_data         (register_data[side]),
          .outbound_reg_wr_be           (register_be[side]),
          .outbound_registers_pending   (registers_pending[side]),
          .outbound_registers_walk      (registers_walk[side]),
          .outbound_records_clear       (records_clear[side]),
          .bar0_write_pending           (bar0_write_pending[side]),
          .outbound_retire_count        (retire_count[side]),
          .outbound_np_push_valid       (np_push_valid[side]),
          .outbound_np_push_addr        (np_push_addr[side]),
          .outbound_np_push_length      (np_push_length[side]),
          .outbound_np_push_first_be    (np_push_first_be[side]),
          .outbound_np_push_last_be     (np_push_last_be[side]),
          .outbound_np_push_requester_id(np_push_requester_id[side]),
          .outbound_np_push_tag         (np_push_tag[side]),
          .outbound_np_push_tc          (np_push_tc[side]),
          .outbound_np_push_attr        (np_push_attr[side]),
          .outbound_np_push_stamp       (np_push_stamp[side]),
          .outbound_np_push_window      (np_push_window[side]),
          .outbound_np_push_epoch       (np_push_epoch[side]),
          .outbound_np_release_valid    (np_release_valid[side]),
          .outbound_rcpl_valid          (rcpl_valid[side]),
          .outbound_rcpl_ready          (rcpl_ready[side]),
          .outbound_rcpl_status         (rcpl_status[side]),
          .outbound_rcpl_byte_count     (rcpl_byte_count[side]),
          .outbound_rcpl_lower_addr     (rcpl_lower_addr[side]),
          .outbound_rcpl_requester_id   (rcpl_requester_id[side]),
          .outbound_rcpl_tag            (rcpl_tag[side]),
          .outbound_rcpl_tc             (rcpl_tc[side]),
          .outbound_rcpl_attr           (rcpl_attr[side]),
          .outbound_rcpl_length         (rcpl_length[side]),
          .outbound_rcpl_row            (rcpl_row[side]),
          .outbound_rcpl_dw             (rcpl_dw[side]),
          .outbound_rcpl_poison         (rcpl_poison[side]),
          .outbound_rcpl_data_credits   (rcpl_data_credits[side]),
          .outbound_rcpl_sent           (rcpl_sent[side]),
          .outbound_cbuf_rd_en          (cbuf_rd_en[side]),
          .outbound_cbuf_rd_row         (cbuf_rd_row[side]),
          .outbound_cbuf_rd_data        (cbuf_rd_data[side]),
          .inbound_head_valid           (head_valid[Far]),
          .inbound_head_addr            (head_addr[Far]),
          .inbound_head_length          (head_length[Far]),
          .inbound_head_first_be        (head_first_be[Far]),
          .inbound_head_last_be         (head_last_be[Far]),
          .inbound_head_tc              (head_tc[Far]),
          .inbound_head_attr            (head_attr[Far]),
          .inbound_head_row             (head_row[Far]),
          .inbound_head_retire          (head_retire[Far]),
          .inbound_head_discard         (head_discard[Far]),
          .inbound_head_started         (head_started[Far]),
          .inbound_posted_idle          (posted_idle[side]),
          .inbound_flush                (flush[Far]),
          .inbound_retire_count         (retire_count[Far]),
          .inbound_arrival_count        (arrival_count[Far]),
          .inbound_pay_rd_en            (pay_rd_en[Far]),
          .inbound_pay_rd_row           (pay_rd_row[Far]),
          .inbound_pay_rd_data          (pay_rd_data[Far]),
          .inbound_doorbell_valid       (doorbell_valid[Far]),
          .inbound_doorbell_bits        (doorbell_bits[Far]),
          .inbound_piece_valid          (piece_valid[Far]),
          .inbound_piece_ready          (piece_ready[Far]),
          .inbound_piece_addr           (piece_addr[Far]),
          .inbound_piece_length         (piece_length[Far]),
          .inbound_piece_first_be       (piece_first_be[Far]),
          .inbound_piece_last_be        (piece_last_be[Far]),
          .inbound_piece_tag            (piece_tag[Far]),
          .inbound_piece_tc             (piece_tc[Far]),
          .inbound_piece_attr           (piece_attr[Far])
      );

      ipn_dir #(
          .SIDE        (side),
          .READ_PATH_EN(READ_PATH_EN)
      ) u_dir (
          .clk                         (clk),
          .rst_n                       (rst_n),
          .ingress_rst_n               (port_rst_n[side]),
          .egress_rst_n                (port_rst_n[Far]),
          .ingress_alloc_valid         (alloc_valid[side]),
          .ingress_alloc_sender        (alloc_sender[side]),
          .ingress_alloc_rows          (alloc_rows[side]),
          .ingress_alloc_data_credits  (alloc_data_credits[side]),
          .ingress_alloc_ok            (alloc_ok[side]),
          .ingress_alloc_seq           (alloc_seq[side]),
          .ingress_alloc_row           (alloc_row[side]),
          .ingress_pay_wr_valid        (pay_wr_valid[side]),
          .ingress_pay_wr_row          (pay_wr_row[side]),
          .ingress_pay_wr_data         (pay_wr_data[side]),
          .ingress_rec_wr_valid        (rec_wr_valid[side]),
          .ingress_rec_wr_seq          (rec_wr_seq[side]),
          .ingress_rec_wr_kind         (rec_wr_kind[side]),
          .ingress_rec_wr_addr         (rec_wr_addr[side]),
          .ingress_rec_wr_length       (rec_wr_length[side]),
          .ingress_rec_wr_first_be     (rec_wr_first_be[side]),
          .ingress_rec_wr_last_be      (rec_wr_last_be[side]),
          .ingress_rec_wr_tc           (rec_wr_tc[side]),
          .ingress_rec_wr_attr         (rec_wr_attr[side]),
          .ingress_rec_wr_offset       (rec_wr_offset[side]),
          .ingress_release_valid       (release_valid[side]),
          .ingress_release_retired     (release_retired[side]),
          .ingress_retired_ph          (retired_ph[side]),
          .ingress_retired_pd          (retired_pd[side]),
          .ingress_quiet_ph            (quiet_ph[side]),
          .ingress_quiet_pd            (quiet_pd[side]),
          .ingress_reg_wr_valid        (register_valid[side]),
          .ingress_reg_wr_offset       (register_offset[side]),
          .ingress_reg_wr_data         (register_data[side]),
          .ingress_reg_wr_be           (register_be[side]),
          .ingress_registers_pending   (registers_pending[side]),
          .ingress_registers_walk      (registers_walk[side]),
          .ingress_records_clear       (records_clear[side]),
          .arrival_count               (arrival_count[side]),
          .retire_count                (retire_count[side]),
          .return_arrival_count        (arrival_count[Far]),
          .return_retire_count         (retire_count[Far]),
          .egress_head_valid           (head_valid[side]),
          .egress_head_addr            (head_addr[side]),
          .egress_head_length          (head_length[side]),
          .egress_head_first_be        (head_first_be[side]),
          .egress_head_last_be         (head_last_be[side]),
          .egress_head_tc              (head_tc[side]),
          .egress_head_attr            (head_attr[side]),
          .egress_head_row             (head_row[side]),
          .egress_head_retire          (head_retire[side]),
          .egress_head_discard         (head_discard[side]),
          .egress_head_started         (head_started[side]),
          .egress_posted_idle          (posted_idle[Far]),
          .egress_flush                (flush[side]),
          .egress_pay_rd_en            (pay_rd_en[side]),
          .egress_pay_rd_row           (pay_rd_row[side]),
          .egress_pay_rd_data          (pay_rd_data[side]),
          .egress_doorbell_valid       (doorbell_valid[side]),
          .egress_doorbell_bits        (doorbell_bits[side]),
          .discard_valid               (discard_valid[side]),
          .discard_count               (discard_count[side]),
          .discard_cause_egress        (discard_cause_egress[side]),
          .ingress_cfg_mps             (cfg_mps[side]),
          .ingress_cfg_bus             (cfg_bus[side]),
          .ingress_cfg_device          (cfg_device[side]),
          .egress_cfg_mrrs             (cfg_mrrs[Far]),
          .egress_cfg_bus_master_en    (cfg_bus_master_en[Far]),
          .egress_cfg_ext_tag_en       (cfg_ext_tag_en[Far]),
          .egress_cfg_bus              (cfg_bus[Far]),
          .egress_cfg_device           (cfg_device[Far]),
          .containment                 (containment),
          .us_tick                     (us_tick),
          .time_us                     (time_us[`IPN_US_W-1:0]),
          .cpl_timeout_us              (cpl_timeout_us),
          .ingress_np_push_valid       (np_push_valid[side]),
          .ingress_np_push_addr        (np_push_addr[side]),
          .ingress_np_push_length      (np_push_length[side]),
          .ingress_np_push_first_be    (np_push_first_be[side]),
          .ingress_np_push_last_be     (np_push_last_be[side]),
          .ingress_np_push_requester_id(np_push_requester_id[side]),
          .ingress_np_push_tag         (np_push_tag[side]),
          .ingress_np_push_tc          (np_push_tc[side]),
          .ingress_np_push_attr        (np_push_attr[side]),
          .ingress_np_push_stamp       (np_push_stamp[side]),
          .ingress_np_push_window      (np_push_window[side]),
          .ingress_np_push_epoch       (np_push_epoch[side]),
          .ingress_np_release_valid    (np_release_valid[side]),
          .egress_piece_valid          (piece_valid[side]),
          .egress_piece_ready          (piece_ready[side]),
          .egress_piece_addr           (piece_addr[side]),
          .egress_piece_length         (piece_length[side]),
          .egress_piece_first_be       (piece_first_be[side]),
          .egress_piece_last_be        (piece_last_be[side]),
          .egress_piece_tag            (piece_tag[side]),
          .egress_piece_tc             (piece_tc[side]),
          .egress_piece_attr           (piece_attr[side]),
          .egress_cpl_beat_valid       (cpl_beat_valid[Far]),
          .egress_cpl_beat_sop         (cpl_beat_sop[Far]),
          .egress_cpl_beat_eop         (cpl_beat_eop[Far]),
          .egress_cpl_beat_data        (cpl_beat_data[Far]),
          .egress_cpl_beat_byte_valid  (cpl_beat_byte_valid[Far]),
          .egress_cpl_valid            (cpl_valid[Far]),
          .egress_cpl_header           (cpl_header[Far]),
          .egress_cpl_poisoned         (cpl_poisoned[Far]),
          .egress_cpl_malformed        (cpl_malformed[Far]),
          .egress_cpl_stamp            (cpl_stamp[Far]),
          .ingress_rcpl_valid          (rcpl_valid[side]),
          .ingress_rcpl_ready          (rcpl_ready[side]),
          .ingress_rcpl_status         (rcpl_status[side]),
          .ingress_rcpl_byte_count     (rcpl_byte_count[side]),
          .ingress_rcpl_lower_addr     (rcpl_lower_addr[side]),
          .ingress_rcpl_requester_id   (rcpl_requester_id[side]),
          .ingress_rcpl_tag            (rcpl_tag[side]),
          .ingress_rcpl_tc             (rcpl_tc[side]),
          .ingress_rcpl_attr           (rcpl_attr[side]),
          .ingress_rcpl_length         (rcpl_length[side]),
          .ingress_rcpl_row            (rcpl_row[side]),
          .ingress_rcpl_dw             (rcpl_dw[side]),
          .ingress_rcpl_poison         (rcpl_poison[side]),
          .ingress_rcpl_data_credits   (rcpl_data_credits[side]),
          .ingress_rcpl_sent           (rcpl_sent[side]),
          .ingress_cbuf_rd_en          (cbuf_rd_en[side]),
          .ingress_cbuf_rd_row         (cbuf_rd_row[side]),
          .ingress_cbuf_rd_data        (cbuf_rd_data[side]),
          .ev_cpl_valid                (ev_cpl_valid[side]),
          .ev_cpl_err_type             (ev_cpl_err_type[side]),
          .ev_cpl_reason               (ev_cpl_reason[side]),
          .ev_cpl_header               (ev_cpl_header[side]),
          .ev_cpl_epoch                (ev_cpl_epoch[side]),
          .ev_timeout_valid            (ev_timeout_valid[side]),
          .ev_timeout_header           (ev_timeout_header[side]),
          .ev_timeout_epoch            (ev_timeout_epoch[side]),
          .ev_abort_valid              (ev_abort_valid[side]),
          .ev_abort_header             (ev_abort_header[side]),
          .ev_abort_epoch              (ev_abort_epoch[side]),
          .win_busy                    (win_busy[side]),
          .empty                       (reads_empty[side]),
          .send_empty                  (send_empty[side])
      );
    end
  endgenerate

  // ------------------------------------------------------------------
  // Scratchpads
  if (DOORBELL_EN != 0) begin : g_scratchpad
    ipn_scratchpad u_scratchpad (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .host_scratch_wr_valid  (scratch_wr_valid[Host]),
        .host_scratch_wr_index  (scratch_wr_index[Host]),
        .host_scratch_wr_data   (scratch_wr_data[Host]),
        .host_scratch_wr_be     (scratch_wr_be[Host]),
        .secure_scratch_wr_valid(scratch_wr_valid[Secure]),
        .secure_scratch_wr_index(scratch_wr_index[Secure]),
        .secure_scratch_wr_data (scratch_wr_data[Secure]),
        .secure_scratch_wr_be   (scratch_wr_be[Secure]),
        .scratch_rd_data        (scratch_rd_data)
    );
  end else begin : g_no_scratchpad
    wire unused_scratch;

    assign unused_scratch = ^{
        scratch_wr_valid[Host],
        scratch_wr_index[Host],
        scratch_wr_data[Host],
        scratch_wr_be[Host],
        scratch_wr_valid[Secure],
        scratch_wr_index[Secure],
        scratch_wr_data[Secure],
        scratch_wr_be[Secure]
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
      .host_dwin_enable        (dwin_enable[Host]),
      .host_dwin_allow_posted  (dwin_allow_posted[Host]),
      .host_dwin_allow_np      (dwin_allow_np[Host]),
      .host_dwin_size          (dwin_size[Host]),
      .host_dwin_target        (dwin_target[Host]),
      .secure_dwin_enable      (dwin_enable[Secure]),
      .secure_dwin_allow_posted(dwin_allow_posted[Secure]),
      .secure_dwin_allow_np    (dwin_allow_np[Secure]),
      .secure_dwin_size        (dwin_size[Secure]),
      .secure_dwin_target      (dwin_target[Secure]),
      .oneway_enable           (oneway_enable),
      .oneway_dir              (oneway_dir),
      .secure_range_enable     (secure_range_enable),
      .secure_range_base       (secure_range_base),
      .secure_range_limit      (secure_range_limit),
      .lock                    (lock),
      .host_lwin_enable        (lwin_enable[Host]),
      .host_lwin_allow_posted  (lwin_allow_posted[Host]),
      .host_lwin_allow_np      (lwin_allow_np[Host]),
      .host_lwin_size          (lwin_size[Host]),
      .secure_lwin_enable      (lwin_enable[Secure]),
      .secure_lwin_allow_posted(lwin_allow_posted[Secure]),
      .secure_lwin_allow_np    (lwin_allow_np[Secure]),
      .secure_lwin_size        (lwin_size[Secure]),
      .host_seg_lookup_en      (seg_lookup_en[Host]),
      .host_seg_lookup_addr    (seg_lookup_addr[Host]),
      .host_seg_lookup_valid   (seg_lookup_valid[Host]),
      .host_seg_lookup_target  (seg_lookup_target[Host]),
      .secure_seg_lookup_en    (seg_lookup_en[Secure]),
      .secure_seg_lookup_addr  (seg_lookup_addr[Secure]),
      .secure_seg_lookup_valid (seg_lookup_valid[Secure]),
      .secure_seg_lookup_target(seg_lookup_target[Secure]),
      .host_win_busy           (win_busy[H2s]),
      .secure_win_busy         (win_busy[S2h]),
      .host_hold               (hold[Host]),
      .secure_hold             (hold[Secure]),
      .h2s_reads_empty         (reads_empty[H2s]),
      .s2h_reads_empty         (reads_empty[S2h]),
      .to_host_send_empty      (sender_quiet[Host]),
      .to_secure_send_empty    (sender_quiet[Secure]),
      .to_host_others_quiet    (others_quiet[Host]),
      .to_secure_others_quiet  (others_quiet[Secure]),
      .host_exit_ready         (exit_ready[Host]),
      .secure_exit_ready       (exit_ready[Secure]),
      .host_posted_filter      (posted_filter[Host]),
      .secure_posted_filter    (posted_filter[Secure]),
      .pacer_stop              (pacer_stop),
      .host_rx_hold            (rx_hold[Host]),
      .secure_rx_hold          (rx_hold[Secure]),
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
      .host_rst_n              (logic_rst_n[Host]),
      .secure_rst_n            (logic_rst_n[Secure]),
      .host_ev_valid           (ev_valid[Host]),
      .host_ev_err_type        (ev_err_type[Host]),
      .host_ev_reason          (ev_reason[Host]),
      .host_ev_posted          (ev_posted[Host]),
      .host_ev_forwarded       (ev_forwarded[Host]),
      .host_ev_header          (ev_header[Host]),
      .host_ev_epoch           (ev_epoch[Host]),
      .secure_ev_valid         (ev_valid[Secure]),
      .secure_ev_err_type      (ev_err_type[Secure]),
      .secure_ev_reason        (ev_reason[Secure]),
      .secure_ev_posted        (ev_posted[Secure]),
      .secure_ev_forwarded     (ev_forwarded[Secure]),
      .secure_ev_header        (ev_header[Secure]),
      .secure_ev_epoch         (ev_epoch[Secure]),
      .host_cpl_valid          (cpl_valid[Host]),
      .host_cpl_header         (cpl_header[Host]),
      .host_cpl_malformed      (cpl_malformed[Host]),
      .secure_cpl_valid        (cpl_valid[Secure]),
      .secure_cpl_header       (cpl_header[Secure]),
      .secure_cpl_malformed    (cpl_malformed[Secure]),
      .host_ev_cpl_valid       (ev_cpl_valid[S2h]),
      .host_ev_cpl_err_type    (ev_cpl_err_type[S2h]),
      .host_ev_cpl_reason      (ev_cpl_reason[S2h]),
      .host_ev_cpl_header      (ev_cpl_header[S2h]),
      .host_ev_cpl_epoch       (ev_cpl_epoch[S2h]),
      .host_ev_timeout_valid   (ev_timeout_valid[S2h]),
      .host_ev_timeout_header  (ev_timeout_header[S2h]),
      .host_ev_timeout_epoch   (ev_timeout_epoch[S2h]),
      .host_ev_abort_valid     (ev_abort_valid[H2s]),
      .host_ev_abort_header    (ev_abort_header[H2s]),
      .host_ev_abort_epoch     (ev_abort_epoch[H2s]),
      .secure_ev_cpl_valid     (ev_cpl_valid[H2s]),
      .secure_ev_cpl_err_type  (ev_cpl_err_type[H2s]),
      .secure_ev_cpl_reason    (ev_cpl_reason[H2s]),
      .secure_ev_cpl_header    (ev_cpl_header[H2s]),
      .secure_ev_cpl_epoch     (ev_cpl_epoch[H2s]),
      .secure_ev_timeout_valid (ev_timeout_valid[H2s]),
      .secure_ev_timeout_header(ev_timeout_header[H2s]),
      .secure_ev_timeout_epoch (ev_timeout_epoch[H2s]),
      .secure_ev_abort_valid   (ev_abort_valid[S2h]),
      .secure_ev_abort_header  (ev_abort_header[S2h]),
      .secure_ev_abort_epoch   (ev_abort_epoch[S2h]),
      .h2s_discard_valid       (discard_valid[H2s]),
      .h2s_discard_count       (discard_count[H2s]),
      .h2s_discard_cause_egress(discard_cause_egress[H2s]),
      .s2h_discard_valid       (discard_valid[S2h]),
      .s2h_discard_count       (discard_count[S2h]),
      .s2h_discard_cause_egress(discard_cause_egress[S2h]),
      .host_bme_discard        (bme_discard[Host]),
      .secure_bme_discard      (bme_discard[Secure]),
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
      .host_drop_count         (drop_count[Host]),
      .secure_drop_count       (drop_count[Secure]),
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
