// Proof-size build of nh_smt: two threads, 8-entry queues, 24 registers per class
module nh_smt_proof
  import nh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic             psel_i,
    input  logic             penable_i,
    input  logic             pwrite_i,
    input  apb_addr_t        paddr_i,
    input  logic      [31:0] pwdata_i,
    output logic      [31:0] prdata_o,
    output logic             pready_o,
    output logic             pslverr_o,

    input  logic    [NhCfgProof.threads-1:0]                       fe_valid_i,
    input  nh_uop_t [NhCfgProof.threads-1:0][GroupWidth-1:0]       fe_uop_i,
    input  logic    [NhCfgProof.threads-1:0][GroupWidth-1:0][63:0] fe_payload_i,
    input  logic    [NhCfgProof.threads-1:0][GroupWidth-1:0][31:0] fe_tag_i,
    output logic                                                   fe_take_valid_o,
    output thread_t                                                fe_take_thread_o,
    output logic    [         GroupCntW-1:0]                       fe_take_count_o,
    output logic    [NhCfgProof.threads-1:0]                       active_o,

    output nh_issue_t [NumIssuePorts-1:0]       issue_o,
    output logic      [NumIssuePorts-1:0][63:0] issue_payload_o,

    input  nh_exec_result_t [NumExecPorts-1:0] exec_result_i,
    input  nh_slot_req_t    [NumExecPorts-1:0] exec_slot_req_i,
    output logic            [NumExecPorts-1:0] exec_slot_gnt_o,

    input nh_addr_result_t [NumAddrPorts-1:0] addr_result_i,

    output nh_prf_write_t [NumLoadResults-1:0] load_result_o,

    output nh_commit_t [CommitWidth-1:0]       commit_o,
    output logic       [CommitWidth-1:0][31:0] commit_tag_o,

    output nh_flush_t   [ NumFlushes-1:0]       flush_o,
    output logic        [ NumFlushes-1:0][31:0] flush_tag_o,
    output nh_resolve_t [NumResolves-1:0]       resolve_o,

    output nh_ld_req_t  [NumLoadPipes-1:0] ld_req_o,
    input  nh_ld_rsp_t  [NumLoadPipes-1:0] ld_rsp_i,
    input  nh_ld_fill_t                    ld_fill_i,

    output nh_st_req_t  st_req_o,
    input  nh_st_rsp_t  st_rsp_i,
    input  nh_st_done_t st_done_i,

    input nh_inval_t     inval_i,
    input nh_atomic_wr_t atomic_wr_i
);

  localparam int unsigned Threads = NhCfgProof.threads;

  logic [63:0] payload_in[Threads][GroupWidth];
  logic [31:0] tag_in[Threads][GroupWidth];
  logic [63:0] payload_out[NumIssuePorts];
  logic [31:0] commit_tag[CommitWidth];
  logic [31:0] flush_tag[NumFlushes];
  nh_ld_req_t ld_req[NumLoadPipes];
  nh_ld_rsp_t ld_rsp[NumLoadPipes];

  // Unpacked type-parameter ports flattened for the proof harness
  for (genvar thread = 0; thread < Threads; thread++) begin : g_thread
    for (genvar slot = 0; slot < GroupWidth; slot++) begin : g_slot
      assign payload_in[thread][slot] = fe_payload_i[thread][slot];
      assign tag_in[thread][slot] = fe_tag_i[thread][slot];
    end
  end

  for (genvar port = 0; port < NumIssuePorts; port++) begin : g_issue
    assign issue_payload_o[port] = payload_out[port];
  end

  for (genvar slot = 0; slot < CommitWidth; slot++) begin : g_commit
    assign commit_tag_o[slot] = commit_tag[slot];
  end

  for (genvar event_idx = 0; event_idx < NumFlushes; event_idx++) begin : g_flush
    assign flush_tag_o[event_idx] = flush_tag[event_idx];
  end

  for (genvar pipe = 0; pipe < NumLoadPipes; pipe++) begin : g_pipe
    assign ld_req_o[pipe] = ld_req[pipe];
    assign ld_rsp[pipe]   = ld_rsp_i[pipe];
  end

  nh_smt #(
      .Cfg      (NhCfgProof),
      .payload_t(logic [63:0]),
      .fe_tag_t (logic [31:0])
  ) u_smt (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .fe_valid_i      (fe_valid_i),
      .fe_uop_i        (fe_uop_i),
      .fe_payload_i    (payload_in),
      .fe_tag_i        (tag_in),
      .fe_take_valid_o (fe_take_valid_o),
      .fe_take_thread_o(fe_take_thread_o),
      .fe_take_count_o (fe_take_count_o),
      .active_o        (active_o),
      .issue_o         (issue_o),
      .issue_payload_o (payload_out),
      .exec_result_i   (exec_result_i),
      .exec_slot_req_i (exec_slot_req_i),
      .exec_slot_gnt_o (exec_slot_gnt_o),
      .addr_result_i   (addr_result_i),
      .load_result_o   (load_result_o),
      .commit_o        (commit_o),
      .commit_tag_o    (commit_tag),
      .flush_o         (flush_o),
      .flush_tag_o     (flush_tag),
      .resolve_o       (resolve_o),
      .ld_req_o        (ld_req),
      .ld_rsp_i        (ld_rsp),
      .ld_fill_i       (ld_fill_i),
      .st_req_o        (st_req_o),
      .st_rsp_i        (st_rsp_i),
      .st_done_i       (st_done_i),
      .inval_i         (inval_i),
      .atomic_wr_i     (atomic_wr_i)
  );

endmodule
