// Load-store unit: DTCM access, store buffer, AXI master and local device port.
module gs_lsu (
    input  logic                   clk_i,
    input  logic                   rst_ni,         // system reset
    input  logic                   core_rst_ni,    // system or controlled reset
    input  logic                   quiesce_i,      // no new AXI read
           gs_pipe_if.stage        pipe,
           gs_lsu_if.lsu           lsu,
           gs_fwd_if.lsu           fwd,
           gs_ckpt_if.store_buffer ckpt,
           gs_pmp_if.checker_port  pmp,
           gs_tcm_if.requester     dtcm,
           gs_scrub_if.owner       scrub,
           gs_axi_if.master        axi,
           gs_dev_if.requester     dev,
    output logic                   stores_idle_o,
    output gs_pkg::unit_events_t   event_o,
    output gs_pkg::stage_flags_t   tmr_err_o
);
  import gs_pkg::*;

  // ---------------------------------------------------------------------------
  // ACCESS HELPERS
  // ---------------------------------------------------------------------------
  function automatic logic [3:0] lane_mask(input logic [1:0] offset, input mem_size_e size);
    case (size)
      MEM_BYTE: return 4'b0001 << offset;
      MEM_HALF: return 4'b0011 << offset;
      default:  return 4'b1111;
    endcase
  endfunction

  function automatic word_t load_value(input word_t word, input logic [1:0] offset,
                                       input mem_size_e size, input logic zero_extend);
    word_t shifted;
    shifted = word >> {offset, 3'b000};
    case (size)
      MEM_BYTE: return zero_extend ? {24'b0, shifted[7:0]} : {{24{shifted[7]}}, shifted[7:0]};
      MEM_HALF: return zero_extend ? {16'b0, shifted[15:0]} : {{16{shifted[15]}}, shifted[15:0]};
      default:  return shifted;
    endcase
  endfunction

  function automatic word_t align_load(input word_t word, input logic sign,
                                       input logic [3:0][3:0] select, input logic [2:0] extend);
    word_t aligned;
    for (int k = 0; k < 4; k++) begin
      aligned[k*8+:8] = '0;
      for (int lane = 0; lane < 4; lane++) begin
        aligned[k*8+:8] |= {8{select[k][lane]}} & word[lane*8+:8];
      end
      if (k > 0) aligned[k*8+:8] |= {8{extend[k-1] && sign}};
    end
    return aligned;
  endfunction

  function automatic word_t merge_lanes(input logic [3:0] mask, input word_t primary,
                                        input word_t secondary);
    word_t merged;
    for (int lane = 0; lane < 4; lane++) begin
      merged[lane*8+:8] = mask[lane] ? primary[lane*8+:8] : secondary[lane*8+:8];
    end
    return merged;
  endfunction

  // ---------------------------------------------------------------------------
  // STATE TYPES
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [3:0] fwd_mask;
    word_t      word;
    logic       dtcm_single;
    logic       dtcm_double;
    logic       persist;      // the word failed again after its rollback
    priv_e      priv;
    logic       ar_issued;
    logic       axi_back;
    logic       axi_err;
  } m_res_t;

  typedef struct packed {
    logic       valid;
    logic       load;
    logic       store;
    word_t      addr;
    mem_size_e  size;
    logic       zero_extend;
    logic       uncorr;
    logic       dtcm_uncorr;
    logic       exc;
    region_e    region;
    priv_e      priv;
    logic [3:0] fwd_mask;
    word_t      word;         // load data so far, or store data on its lanes
    logic       axi_need;
    logic       ar_issued;
    logic       axi_back;
    logic       axi_err;
  } w_op_t;

  typedef struct packed {
    logic      pending;      // scoreboard, held until the journal slot commits
    logic      returned;
    logic      ret_valid;    // return pulse to writeback and the checkpoint
    word_t     ret_data;
    reg_addr_t rd;
    word_t     addr;
    mem_size_e size;
    logic      zero_extend;
  } dev_load_t;

  typedef struct packed {
    logic      valid;
    tcm_addr_t addr;
  } persist_t;

  // ---------------------------------------------------------------------------
  // PIPELINE DECISIONS
  // ---------------------------------------------------------------------------
  logic flush;
  logic w_take;

  assign flush  = pipe.flush;
  assign w_take = !pipe.flush && !pipe.hold_w;

  m_res_t               m_res_q;
  m_res_t               m_res_d;
  w_op_t                w_q;
  w_op_t                w_d;
  dev_load_t            dev_q;
  dev_load_t            dev_d;
  persist_t             persist_q;
  persist_t             persist_d;

  // Port and bus status
  logic                 load_gnt;
  logic                 dtcm_write;
  logic                 dtcm_window_write;
  tcm_addr_t            dtcm_write_addr;
  logic                 sb_full;
  logic                 sb_device;
  logic                 sb_device_busy;
  logic      [3:0]      sb_fwd_mask;
  word_t                sb_fwd_data;
  logic                 sb_fwd_inflight;
  logic                 sb_probe_inflight;
  logic                 dtcm_drain_valid;
  tcm_addr_t            dtcm_drain_addr;
  logic      [3:0]      dtcm_drain_strb;
  word_t                dtcm_drain_data;
  logic                 rd_free;
  logic                 rd_idle;
  logic                 rd_push;
  word_t                rd_addr;
  mem_size_e            rd_size;
  logic                 rd_device;
  priv_e                rd_priv;
  logic                 mem_ret;
  word_t                mem_ret_data;
  logic                 mem_ret_err;
  logic                 rd_device_busy;
  logic                 dev_free;
  logic                 dev_busy;
  logic                 dev_ret;
  word_t                dev_ret_raw;
  logic                 dtcm_drain_issue;
  logic                 rmw_corrected;
  logic                 rmw_uncorr;
  tcm_addr_t            rmw_addr;
  logic                 dtcm_err;
  logic                 bus_err;

  // ---------------------------------------------------------------------------
  // X: ACCESS CHECKS AND DTCM REQUEST
  // ---------------------------------------------------------------------------
  logic                 load_req;
  tcm_addr_t            x_word;
  logic                 held_valid;
  code_t                held_code;
  logic                 m_valid;
  logic                 m_load;
  logic                 m_store;
  word_t                m_addr;
  mem_size_e            m_size;
  logic                 m_zero_extend;
  word_t                m_store_data;
  logic                 m_uncorr;
  logic                 m_first;
  logic                 m_port;
  region_e              m_region;
  logic                 m_misaligned;
  logic                 m_fault;
  priv_e                m_priv;
  logic      [3:0][3:0] m_select;
  logic      [2:0]      m_extend;
  logic      [3:0]      m_sign_lane;
  logic                 held_err;
  logic                 access_err;

  gs_lsu_access u_access (
      .clk_i             (clk_i),
      .rst_ni            (core_rst_ni),
      .flush_i           (flush),
      .hold_x_i          (pipe.hold_x),
      .hold_m_i          (pipe.hold_m),
      .bubble_m_i        (pipe.bubble_m),
      .x_valid_i         (lsu.x_valid),
      .x_load_i          (lsu.x_load),
      .x_store_i         (lsu.x_store),
      .x_addr_i          (lsu.x_addr),
      .x_size_i          (lsu.x_size),
      .x_unsigned_i      (lsu.x_unsigned),
      .x_store_data_i    (lsu.x_store_data),
      .x_uncorr_i        (lsu.x_uncorr),
      .pmp               (pmp),
      .load_gnt_i        (load_gnt),
      .port_code_i       (dtcm.rdata),
      .store_write_i     (dtcm_write),
      .window_write_i    (dtcm_window_write),
      .write_addr_i      (dtcm_write_addr),
      .load_req_o        (load_req),
      .load_addr_o       (x_word),
      .held_valid_o      (held_valid),
      .held_code_o       (held_code),
      .m_valid_o         (m_valid),
      .m_load_o          (m_load),
      .m_store_o         (m_store),
      .m_addr_o          (m_addr),
      .m_size_o          (m_size),
      .m_zero_extend_o   (m_zero_extend),
      .m_store_data_o    (m_store_data),
      .m_uncorr_o        (m_uncorr),
      .m_first_o         (m_first),
      .m_port_o          (m_port),
      .m_region_o        (m_region),
      .m_misaligned_o    (m_misaligned),
      .m_fault_o         (m_fault),
      .m_priv_o          (m_priv),
      .m_select_o        (m_select),
      .m_extend_o        (m_extend),
      .m_sign_lane_o     (m_sign_lane),
      .held_err_o        (held_err),
      .access_err_o      (access_err)
  );

  assign lsu.x_stall = load_req && !load_gnt;

  // ---------------------------------------------------------------------------
  // M: CHECKS
  // ---------------------------------------------------------------------------
  tcm_addr_t       m_word;
  logic      [3:0] m_lanes;
  logic            m_dtcm_load;

  assign m_word      = m_addr[TCM_ADDR_W+1:2];
  assign m_lanes     = lane_mask(m_addr[1:0], m_size);
  assign m_dtcm_load = m_load && (m_region == REGION_DTCM) && !m_misaligned;

  // ---------------------------------------------------------------------------
  // M: DATA AND FORWARDING
  // ---------------------------------------------------------------------------
  code_t        m_code;
  word_t        m_dtcm_data;
  code_t        m_fixed_code;
  logic         m_single;
  logic         m_double;
  logic   [3:0] w_fwd_mask;
  logic   [3:0] fwd_mask;
  word_t        fwd_data;
  m_res_t       m_fresh;
  m_res_t       m_cur;

  assign m_code = m_port ? dtcm.rdata : held_code;

  gs_secded_dec #(
      .DATA_W(XLEN)
  ) u_load_dec (
      .code_i  (m_code),
      .data_o  (m_dtcm_data),
      .code_o  (m_fixed_code),
      .single_o(m_single),
      .double_o(m_double)
  );

  // The store in W is younger than every buffered store
  assign w_fwd_mask = (w_q.valid && w_q.store && !w_q.exc && !w_q.uncorr
      && (w_q.addr[31:2] == m_addr[31:2])) ? lane_mask(
      w_q.addr[1:0], w_q.size
  ) : 4'b0000;
  assign fwd_mask = w_fwd_mask | sb_fwd_mask;
  assign fwd_data = merge_lanes(w_fwd_mask, w_q.word, sb_fwd_data);

  always_comb begin
    m_fresh = '0;
    m_fresh.fwd_mask = fwd_mask;
    m_fresh.word = merge_lanes(fwd_mask, fwd_data, (m_region == REGION_DTCM) ? m_dtcm_data : '0);
    m_fresh.dtcm_single = m_dtcm_load && m_single;
    m_fresh.dtcm_double = m_dtcm_load && m_double && ((m_lanes & ~fwd_mask) != 4'b0000);
    m_fresh.persist = m_fresh.dtcm_double && persist_q.valid && (persist_q.addr == m_word);
    m_fresh.priv = m_priv;
  end

  // Results are taken in the first cycle and held while M is held, because
  // buffered stores may drain and leave in the meantime.
  assign m_cur = m_first ? m_fresh : m_res_q;

  // The sign of a sub-word load fans out to up to 24 bits. Its lane is picked
  // apart for the port word and for the other lanes, and the kept wires hold
  // the early halves, so that the fan-out starts right after the decoder.
  (* keep *)logic [3:0] m_sign_port;  // sign lane, taken from the port word
  (* keep *)logic       m_sign_other;  // sign from a forwarded or held lane
  logic       m_sign;
  logic [3:0] m_port_lanes;
  logic [3:0] m_port_signs;
  logic [3:0] m_other_signs;

  assign m_port_lanes = (m_first && (m_region == REGION_DTCM)) ? ~fwd_mask : 4'b0000;
  assign m_port_signs = {m_dtcm_data[31], m_dtcm_data[23], m_dtcm_data[15], m_dtcm_data[7]};

  always_comb begin
    if (m_first) begin
      m_other_signs = fwd_mask & {fwd_data[31], fwd_data[23], fwd_data[15], fwd_data[7]};
    end else begin
      m_other_signs = {m_res_q.word[31], m_res_q.word[23], m_res_q.word[15], m_res_q.word[7]};
    end
  end

  assign m_sign_port = m_sign_lane & m_port_lanes;
  assign m_sign_other = |(m_sign_lane & ~m_port_lanes & m_other_signs);
  assign m_sign = m_sign_other || |(m_sign_port & m_port_signs);

  // ---------------------------------------------------------------------------
  // M: RESULT
  // ---------------------------------------------------------------------------
  logic m_persist;
  logic m_exc_valid;
  logic m_axi_need;
  logic m_uncovered;
  logic m_fresh_uncorr;
  logic m_uncorr_word;

  assign m_persist = m_cur.persist;
  assign m_exc_valid = m_valid && (m_fault || m_persist);

  // A persistent word is a DTCM word, so an AXI memory load needs only the
  // fault decided in X
  assign m_uncovered = (m_lanes & ~m_cur.fwd_mask) != 4'b0000;
  assign m_fresh_uncorr = m_double && m_dtcm_load && ((m_lanes & ~fwd_mask) != 4'b0000)
      && !(persist_q.valid && (persist_q.addr == m_word));
  assign m_uncorr_word = m_first ? m_fresh_uncorr : (m_res_q.dtcm_double && !m_res_q.persist);

  always_comb begin
    lsu.m_exc       = '0;
    lsu.m_exc.valid = m_exc_valid;
    lsu.m_exc.tval  = m_addr;
    if (m_misaligned) lsu.m_exc.cause = m_store ? EXC_STORE_MISALIGNED : EXC_LOAD_MISALIGNED;
    else lsu.m_exc.cause = m_store ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
  end

  assign m_axi_need = m_valid && m_load && (m_region == REGION_AXIMEM) && !m_fault
      && !m_uncorr && m_uncovered;

  assign lsu.m_region = m_region;
  assign lsu.m_dtcm_uncorr = m_valid && !m_fault && !m_uncorr && m_uncorr_word;
  assign lsu.m_data_ready = m_valid && m_load
      && ((m_region == REGION_DTCM) || ((m_region == REGION_AXIMEM) && !m_axi_need));
  assign lsu.m_load_data = align_load(m_cur.word, m_sign, m_select, m_extend);

  // ---------------------------------------------------------------------------
  // AXI MEMORY LOADS
  // ---------------------------------------------------------------------------
  logic w_live;
  logic w_device_load;
  logic dev_issue;
  logic dev_issue_axi;
  logic w_ar_owed;
  logic w_ar_want;
  logic m_ar_want;
  logic w_ar_fire;
  logic m_ar_fire;
  logic mem_ret_w;
  logic mem_ret_m;

  assign w_live        = w_q.valid && !w_q.exc && !w_q.uncorr;
  assign w_device_load = w_live && w_q.load && region_is_device(w_q.region);
  assign dev_issue     = w_device_load && lsu.w_commit;
  assign dev_issue_axi = dev_issue && (w_q.region == REGION_AXIDEV);

  // A load is not sent while a released store to its word is still owed its
  // write response. A load in M also waits while W holds a fence, which
  // commits only after every older write has been answered. Under quiesce no
  // read is sent at all, so the bus can settle.
  assign w_ar_owed     = w_live && w_q.axi_need && !w_q.ar_issued;
  assign w_ar_want     = w_ar_owed && !sb_probe_inflight && !quiesce_i;
  assign m_ar_want     = m_axi_need && !m_cur.ar_issued && !sb_fwd_inflight && !quiesce_i
      && !lsu.w_fence;
  assign w_ar_fire     = !dev_issue_axi && w_ar_want && rd_free && !flush;
  assign m_ar_fire     = !dev_issue_axi && !w_ar_owed && m_ar_want && rd_free && !flush;

  assign rd_push       = dev_issue_axi || w_ar_fire || m_ar_fire;
  assign rd_device     = dev_issue_axi;
  assign rd_addr       = m_ar_fire ? m_addr : w_q.addr;
  assign rd_size       = m_ar_fire ? m_size : w_q.size;
  assign rd_priv       = m_ar_fire ? m_cur.priv : w_q.priv;

  // Memory read data goes to the oldest load still owed it
  assign mem_ret_w     = mem_ret && w_q.valid && w_q.ar_issued && !w_q.axi_back;
  assign mem_ret_m     = mem_ret && !mem_ret_w;

  always_comb begin
    m_res_d = m_cur;
    if (m_ar_fire) m_res_d.ar_issued = 1'b1;
    if (mem_ret_m) begin
      m_res_d.axi_back = 1'b1;
      m_res_d.axi_err  = mem_ret_err;
      m_res_d.word     = merge_lanes(m_cur.fwd_mask, m_cur.word, mem_ret_data);
    end
  end

  // ---------------------------------------------------------------------------
  // W
  // ---------------------------------------------------------------------------
  always_comb begin
    w_d = w_q;
    if (w_ar_fire) w_d.ar_issued = 1'b1;
    if (mem_ret_w) begin
      w_d.axi_back = 1'b1;
      w_d.axi_err  = mem_ret_err;
      w_d.word     = merge_lanes(w_q.fwd_mask, w_q.word, mem_ret_data);
    end
    if (flush) begin
      w_d.valid = 1'b0;
    end else if (w_take) begin
      w_d.valid = m_valid;
      w_d.load = m_load;
      w_d.store = m_store;
      w_d.addr = m_addr;
      w_d.size = m_size;
      w_d.zero_extend = m_zero_extend;
      w_d.uncorr = m_uncorr || lsu.m_dtcm_uncorr;
      w_d.dtcm_uncorr = lsu.m_dtcm_uncorr;
      w_d.exc = m_exc_valid;
      w_d.region = m_region;
      w_d.priv = m_cur.priv;
      w_d.fwd_mask = m_cur.fwd_mask;
      w_d.word = m_store ? (m_store_data << {m_addr[1:0], 3'b000}) : m_res_d.word;
      w_d.axi_need = m_axi_need;
      w_d.ar_issued = m_res_d.ar_issued;
      w_d.axi_back = m_res_d.axi_back;
      w_d.axi_err = m_res_d.axi_err;
    end
  end

  logic w_wait_axi;
  logic w_wait_store;
  logic w_wait_device;
  logic dev_load_busy;

  assign dev_load_busy = rd_device_busy || dev_busy || (dev_q.pending && !dev_q.returned);

  assign w_wait_axi = w_live && w_q.axi_need && !w_q.axi_back;
  assign w_wait_store = w_live && w_q.store && sb_full;
  assign w_wait_device = w_device_load && (sb_device || sb_device_busy || dev_load_busy
      || dev_q.pending || ((w_q.region == REGION_AXIDEV) ? !rd_idle : !dev_free));

  assign lsu.w_wait = w_wait_axi || w_wait_store || w_wait_device;
  assign lsu.w_load_data = load_value(w_q.word, w_q.addr[1:0], w_q.size, w_q.zero_extend);

  always_comb begin
    lsu.w_exc       = '0;
    lsu.w_exc.valid = w_q.valid && w_q.axi_back && w_q.axi_err;
    lsu.w_exc.cause = EXC_LOAD_ACCESS;
    lsu.w_exc.tval  = w_q.addr;
  end

  // ---------------------------------------------------------------------------
  // DTCM PORT
  // ---------------------------------------------------------------------------
  logic      load_corrected;
  logic      load_report;
  logic      rmw_known;
  logic      fix_valid;
  logic      fix_pending;
  tcm_addr_t fix_pending_addr;

  // A word from the X buffer may be older than a store drain of the cycle
  // before, so it is written back and reported only while the buffer is still
  // valid. The drain has replaced the upset, and a read-modify-write reports it.
  assign load_corrected = m_valid && m_first && m_dtcm_load && m_single && !m_double;
  assign fix_valid = load_corrected && (m_port || held_valid);

  // A word whose corrected copy still waits for the port was reported by the
  // load that found it, so a later read of the same upset is not reported.
  assign load_report = fix_valid && !(fix_pending && (fix_pending_addr == m_word));

  // A read-modify-write can read an upset that a load has reported and whose
  // correction is not yet written, or that a load reports in its merge or
  // write cycle. The owner checks both cycles.
  assign rmw_known = (fix_pending && (fix_pending_addr == rmw_addr))
      || (load_report && (m_word == rmw_addr));

  gs_lsu_dtcm u_dtcm (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .core_rst_ni       (core_rst_ni),
      .load_req_i        (load_req),
      .load_addr_i       (x_word),
      .load_gnt_o        (load_gnt),
      .drain_valid_i     (dtcm_drain_valid),
      .drain_addr_i      (dtcm_drain_addr),
      .drain_strb_i      (dtcm_drain_strb),
      .drain_data_i      (dtcm_drain_data),
      .drain_issue_o     (dtcm_drain_issue),
      .fix_valid_i       (fix_valid),
      .fix_addr_i        (m_word),
      .fix_code_i        (m_fixed_code),
      .rmw_known_i       (rmw_known),
      .store_write_o     (dtcm_write),
      .window_write_o    (dtcm_window_write),
      .write_addr_o      (dtcm_write_addr),
      .rmw_corrected_o   (rmw_corrected),
      .rmw_uncorr_o      (rmw_uncorr),
      .rmw_addr_o        (rmw_addr),
      .fix_pending_o     (fix_pending),
      .fix_pending_addr_o(fix_pending_addr),
      .scrub             (scrub),
      .dtcm              (dtcm),
      .tmr_err_o         (dtcm_err)
  );

  // ---------------------------------------------------------------------------
  // STORE BUFFER AND BUS PORTS
  // ---------------------------------------------------------------------------
  logic sb_push;

  assign sb_push = w_live && w_q.store && lsu.w_commit;

  gs_lsu_bus u_bus (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .core_rst_ni       (core_rst_ni),
      .push_i            (sb_push),
      .push_addr_i       (w_q.addr),
      .push_size_i       (w_q.size),
      .push_strb_i       (lane_mask(w_q.addr[1:0], w_q.size)),
      .push_data_i       (w_q.word),
      .push_region_i     (w_q.region),
      .push_priv_i       (w_q.priv),
      .push_seq_i        (ckpt.open_seq),
      .release_i         (ckpt.release_valid),
      .release_seq_i     (ckpt.release_seq),
      .discard_i         (ckpt.discard),
      .sb_full_o         (sb_full),
      .sb_device_o       (sb_device),
      .sb_device_busy_o  (sb_device_busy),
      .fwd_word_i        (m_addr[31:2]),
      .fwd_mask_o        (sb_fwd_mask),
      .fwd_data_o        (sb_fwd_data),
      .fwd_inflight_o    (sb_fwd_inflight),
      .probe_word_i      (w_q.addr[31:2]),
      .probe_inflight_o  (sb_probe_inflight),
      .device_busy_i     (dev_load_busy),
      .dtcm_drain_valid_o(dtcm_drain_valid),
      .dtcm_drain_addr_o (dtcm_drain_addr),
      .dtcm_drain_strb_o (dtcm_drain_strb),
      .dtcm_drain_data_o (dtcm_drain_data),
      .dtcm_drain_issue_i(dtcm_drain_issue),
      .rd_free_o         (rd_free),
      .rd_idle_o         (rd_idle),
      .rd_push_i         (rd_push),
      .rd_addr_i         (rd_addr),
      .rd_size_i         (rd_size),
      .rd_device_i       (rd_device),
      .rd_priv_i         (rd_priv),
      .rd_kill_i         (flush),
      .mem_ret_o         (mem_ret),
      .mem_ret_data_o    (mem_ret_data),
      .mem_ret_err_o     (mem_ret_err),
      .rd_device_busy_o  (rd_device_busy),
      .dev_load_i        (dev_issue && (w_q.region == REGION_LDEV)),
      .dev_load_addr_i   (w_q.addr[15:0]),
      .dev_load_strb_i   (lane_mask(w_q.addr[1:0], w_q.size)),
      .dev_pending_addr_i(dev_q.addr),
      .dev_free_o        (dev_free),
      .dev_busy_o        (dev_busy),
      .dev_ret_o         (dev_ret),
      .dev_ret_data_o    (dev_ret_raw),
      .load_corrected_i  (load_report),
      .load_addr_i       (m_word),
      .rmw_corrected_i   (rmw_corrected),
      .rmw_uncorr_i      (rmw_uncorr),
      .rmw_addr_i        (rmw_addr),
      .bus_error_ack_i   (lsu.bus_error_ack),
      .bus_error_irq_o   (lsu.bus_error_irq),
      .bus_error_addr_o  (lsu.bus_error_addr),
      .event_o           (event_o),
      .fence_idle_o      (lsu.stores_idle),
      .stores_idle_o     (stores_idle_o),
      .axi               (axi),
      .dev               (dev),
      .tmr_err_o         (bus_err)
  );

  assign ckpt.sb_full = sb_full;

  // ---------------------------------------------------------------------------
  // DEVICE LOADS
  // ---------------------------------------------------------------------------
  // The return is registered before it reaches writeback and the checkpoint
  always_comb begin
    dev_d           = dev_q;
    dev_d.ret_valid = 1'b0;
    if (dev_ret && dev_q.pending) begin
      dev_d.returned  = 1'b1;
      dev_d.ret_valid = 1'b1;
      dev_d.ret_data  = load_value(dev_ret_raw, dev_q.addr[1:0], dev_q.size, dev_q.zero_extend);
    end
    if (ckpt.dev_slot_committed) dev_d.pending = 1'b0;
    if (dev_issue) begin
      dev_d.pending     = 1'b1;
      dev_d.returned    = 1'b0;
      dev_d.rd          = ckpt.commit_dev_rd;
      dev_d.addr        = w_q.addr;
      dev_d.size        = w_q.size;
      dev_d.zero_extend = w_q.zero_extend;
    end
  end

  assign fwd.dev_pending    = dev_q.pending;
  assign fwd.dev_pending_rd = dev_q.rd;

  assign lsu.dev_ret_valid  = dev_q.ret_valid;
  assign lsu.dev_ret_rd     = dev_q.rd;
  assign lsu.dev_ret_data   = dev_q.ret_data;
  assign ckpt.dev_ret_valid = dev_q.ret_valid;
  assign ckpt.dev_ret_data  = dev_q.ret_data;

  // ---------------------------------------------------------------------------
  // PERSISTENT DTCM ERRORS
  // ---------------------------------------------------------------------------
  always_comb begin
    persist_d = persist_q;
    if (m_valid && m_first && m_dtcm_load && (m_word == persist_q.addr)
        && (!m_double || m_fresh.persist)) begin
      persist_d.valid = 1'b0;
    end
    if (w_q.valid && w_q.dtcm_uncorr && ckpt.rollback) begin
      persist_d.valid = 1'b1;
      persist_d.addr  = w_q.addr[TCM_ADDR_W+1:2];
    end
  end

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  logic m_res_err;
  logic w_err;
  logic dev_err;
  logic persist_err;

  gs_tmr_reg #(
      .WIDTH($bits(m_res_t))
  ) u_m_res_q (
      .clk_i (clk_i),
      .rst_ni(core_rst_ni),
      .en_i  (1'b1),
      .d_i   (m_res_d),
      .q_o   (m_res_q),
      .err_o (m_res_err)
  );

  gs_tmr_reg #(
      .WIDTH($bits(w_op_t))
  ) u_w_q (
      .clk_i (clk_i),
      .rst_ni(core_rst_ni),
      .en_i  (1'b1),
      .d_i   (w_d),
      .q_o   (w_q),
      .err_o (w_err)
  );

  gs_tmr_reg #(
      .WIDTH($bits(dev_load_t))
  ) u_dev_q (
      .clk_i (clk_i),
      .rst_ni(core_rst_ni),
      .en_i  (1'b1),
      .d_i   (dev_d),
      .q_o   (dev_q),
      .err_o (dev_err)
  );

  gs_tmr_reg #(
      .WIDTH($bits(persist_t))
  ) u_persist_q (
      .clk_i (clk_i),
      .rst_ni(core_rst_ni),
      .en_i  (1'b1),
      .d_i   (persist_d),
      .q_o   (persist_q),
      .err_o (persist_err)
  );

  always_comb begin
    tmr_err_o = '0;
    tmr_err_o[STAGE_X] = held_err;
    tmr_err_o[STAGE_M] = access_err || m_res_err;
    tmr_err_o[STAGE_W] = w_err;
    tmr_err_o[STAGE_SYS] = dtcm_err || bus_err || dev_err || persist_err;
  end

endmodule
