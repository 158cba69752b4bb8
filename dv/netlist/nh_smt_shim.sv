// Gate netlist of nh_smt behind the ports of the RTL top, for the top-level testbench.
// The netlist is built with the default payload and tag types, narrower than the
// testbench's, so each distinct payload and tag pair offered by the front end is given a
// handle that travels through the netlist in their place and is looked up on the way out.
module nh_smt
  import nh_pkg::*;
  import nh_tb_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull,
    parameter type payload_t = logic [63:0],
    parameter type fe_tag_t = logic [31:0],
    parameter type ld_req_t = nh_ld_req_t,
    parameter type ld_rsp_t = nh_ld_rsp_t,
    parameter type st_req_t = nh_st_req_t,
    parameter type st_rsp_t = nh_st_rsp_t
) (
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

    input  logic     [Cfg.threads-1:0]                 fe_valid_i,
    input  nh_uop_t  [Cfg.threads-1:0][GroupWidth-1:0] fe_uop_i,
    input  payload_t                                   fe_payload_i    [Cfg.threads][GroupWidth],
    input  fe_tag_t                                    fe_tag_i        [Cfg.threads][GroupWidth],
    output logic                                       fe_take_valid_o,
    output thread_t                                    fe_take_thread_o,
    output logic     [  GroupCntW-1:0]                 fe_take_count_o,
    output logic     [Cfg.threads-1:0]                 active_o,

    output nh_issue_t [NumIssuePorts-1:0] issue_o,
    output payload_t                      issue_payload_o[NumIssuePorts],

    input  nh_exec_result_t [NumExecPorts-1:0] exec_result_i,
    input  nh_slot_req_t    [NumExecPorts-1:0] exec_slot_req_i,
    output logic            [NumExecPorts-1:0] exec_slot_gnt_o,

    input nh_addr_result_t [NumAddrPorts-1:0] addr_result_i,

    output nh_prf_write_t [NumLoadResults-1:0] load_result_o,

    output nh_commit_t [CommitWidth-1:0] commit_o,
    output fe_tag_t                      commit_tag_o[CommitWidth],

    output nh_flush_t   [ NumFlushes-1:0] flush_o,
    output fe_tag_t                       flush_tag_o[NumFlushes],
    output nh_resolve_t [NumResolves-1:0] resolve_o,

    output ld_req_t     ld_req_o [NumLoadPipes],
    input  ld_rsp_t     ld_rsp_i [NumLoadPipes],
    input  nh_ld_fill_t ld_fill_i,

    output st_req_t     st_req_o,
    input  st_rsp_t     st_rsp_i,
    input  nh_st_done_t st_done_i,

    input nh_inval_t     inval_i,
    input nh_atomic_wr_t atomic_wr_i
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned Lanes = Threads * GroupWidth;
  localparam int unsigned NetPayloadBits = 64;
  localparam int unsigned NetTagBits = 32;
  localparam int unsigned PayloadBits = $bits(payload_t);
  localparam int unsigned TagBits = $bits(fe_tag_t);

  localparam int unsigned LdReqBits = $bits(ld_req_t);
  localparam int unsigned LdRspBits = $bits(ld_rsp_t);
  localparam int unsigned StReqBits = $bits(st_req_t);
  localparam int unsigned StRspBits = $bits(st_rsp_t);
  localparam int unsigned NetLdReqBits = $bits(nh_ld_req_t);
  localparam int unsigned NetLdRspBits = $bits(nh_ld_rsp_t);
  localparam int unsigned NetStReqBits = $bits(nh_st_req_t);
  localparam int unsigned NetStRspBits = $bits(nh_st_rsp_t);

  typedef logic [NetPayloadBits-1:0] net_payload_t;
  typedef logic [NetTagBits-1:0] net_tag_t;
  typedef logic [PayloadBits+TagBits-1:0] uop_key_t;

  // The netlist is synthesized at full size with the default cache types
  initial begin
    if (Cfg != NhCfgFull) $fatal(1, "the nh_smt netlist is built at NhCfgFull only");
    if (LdReqBits != NetLdReqBits || LdRspBits != NetLdRspBits || StReqBits != NetStReqBits ||
        StRspBits != NetStRspBits)
      $fatal(1, "the nh_smt netlist is built with the default cache types");
  end

  // Handle tables, kept in a class so that combinational blocks can reach them. Handle 0
  // is never given out, so an idle netlist output never names a uop.
  class handle_table;
    static uop_key_t handle_key[$] = '{'0};
    static int unsigned key_handle[uop_key_t];

    static function int unsigned handle_of(uop_key_t key);
      if (!key_handle.exists(key)) begin
        key_handle[key] = handle_key.size();
        handle_key.push_back(key);
      end
      return key_handle[key];
    endfunction

    static function bit known(int unsigned handle);
      return handle != 0 && handle < handle_key.size();
    endfunction

    static function uop_key_t key_of(int unsigned handle);
      return known(handle) ? handle_key[handle] : '0;
    endfunction
  endclass

  // Front-end payload and tag into handles
  net_payload_t net_fe_payload[Threads][GroupWidth];
  net_tag_t net_fe_tag[Threads][GroupWidth];

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      for (int l = 0; l < GroupWidth; l++) begin
        int unsigned handle;
        handle = 0;
        if (fe_valid_i[t] && fe_uop_i[t][l].valid)
          handle = handle_table::handle_of({fe_payload_i[t][l], fe_tag_i[t][l]});
        net_fe_payload[t][l] = net_payload_t'(handle);
        net_fe_tag[t][l] = net_tag_t'(handle);
      end
    end
  end

  // Unpacked array ports are flat in the netlist, element 0 in the top bits
  logic [Lanes*NetPayloadBits-1:0] flat_fe_payload;
  logic [Lanes*NetTagBits-1:0] flat_fe_tag;
  logic [NumIssuePorts*NetPayloadBits-1:0] flat_issue_payload;
  logic [CommitWidth*NetTagBits-1:0] flat_commit_tag;
  logic [NumFlushes*NetTagBits-1:0] flat_flush_tag;
  logic [NumLoadPipes*LdReqBits-1:0] flat_ld_req;
  logic [NumLoadPipes*LdRspBits-1:0] flat_ld_rsp;

  for (genvar t = 0; t < Threads; t++) begin : g_fe
    for (genvar l = 0; l < GroupWidth; l++) begin : g_lane
      localparam int Slot = Lanes - 1 - (t * GroupWidth + l);
      assign flat_fe_payload[Slot*NetPayloadBits+:NetPayloadBits] = net_fe_payload[t][l];
      assign flat_fe_tag[Slot*NetTagBits+:NetTagBits] = net_fe_tag[t][l];
    end
  end

  for (genvar p = 0; p < NumLoadPipes; p++) begin : g_ld
    localparam int Slot = NumLoadPipes - 1 - p;
    assign ld_req_o[p] = flat_ld_req[Slot*LdReqBits+:LdReqBits];
    assign flat_ld_rsp[Slot*LdRspBits+:LdRspBits] = ld_rsp_i[p];
  end

  // Handles back into the testbench's payload and tag
  int unsigned out_payload[NumIssuePorts];
  net_tag_t out_commit_tag[CommitWidth];
  net_tag_t out_flush_tag[NumFlushes];

  for (genvar p = 0; p < NumIssuePorts; p++) begin : g_issue
    net_payload_t payload;
    assign payload = flat_issue_payload[(NumIssuePorts-1-p)*NetPayloadBits+:NetPayloadBits];
    assign out_payload[p] = payload[NetPayloadBits-1:32] == '0 ? payload[31:0] : 0;
  end

  for (genvar s = 0; s < CommitWidth; s++) begin : g_commit
    assign out_commit_tag[s] = flat_commit_tag[(CommitWidth-1-s)*NetTagBits+:NetTagBits];
  end

  for (genvar f = 0; f < NumFlushes; f++) begin : g_flush
    assign out_flush_tag[f] = flat_flush_tag[(NumFlushes-1-f)*NetTagBits+:NetTagBits];
  end

  always_comb begin
    for (int p = 0; p < NumIssuePorts; p++)
    issue_payload_o[p] = payload_t'(handle_table::key_of(out_payload[p]) >> TagBits);
    for (int s = 0; s < CommitWidth; s++)
    commit_tag_o[s] = fe_tag_t'(handle_table::key_of(out_commit_tag[s]));
    for (int f = 0; f < NumFlushes; f++)
    flush_tag_o[f] = fe_tag_t'(handle_table::key_of(out_flush_tag[f]));
  end

  // A valid output must carry a handle that was given out. Checked between edges, when
  // every output has settled.
  function automatic void check_handle(string port, int index, bit valid, int unsigned handle);
    if (valid && !handle_table::known(handle))
      nh_tb_log::error($sformatf(
                       "%s[%0d] carries %0d, which was never given out", port, index, handle));
  endfunction

  always @(negedge clk_i) begin
    if (rst_ni) begin
      for (int p = 0; p < NumIssuePorts; p++)
      check_handle("issue_payload_o", p, issue_o[p].valid, out_payload[p]);
      for (int s = 0; s < CommitWidth; s++)
      check_handle("commit_tag_o", s, commit_o[s].valid, out_commit_tag[s]);

      // A branch flush is seen to carry a tag that no uop was given, and the testbench
      // redirects it by target, so only thread flushes are held to this.
      for (int f = 0; f < NumFlushes; f++)
      check_handle("flush_tag_o", f, flush_o[f].valid && flush_o[f].kind == FLUSH_THREAD,
                   out_flush_tag[f]);
    end
  end

  nh_smt_gates u_gates (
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
      .fe_payload_i    (flat_fe_payload),
      .fe_tag_i        (flat_fe_tag),
      .fe_take_valid_o (fe_take_valid_o),
      .fe_take_thread_o(fe_take_thread_o),
      .fe_take_count_o (fe_take_count_o),
      .active_o        (active_o),
      .issue_o         (issue_o),
      .issue_payload_o (flat_issue_payload),
      .exec_result_i   (exec_result_i),
      .exec_slot_req_i (exec_slot_req_i),
      .exec_slot_gnt_o (exec_slot_gnt_o),
      .addr_result_i   (addr_result_i),
      .load_result_o   (load_result_o),
      .commit_o        (commit_o),
      .commit_tag_o    (flat_commit_tag),
      .flush_o         (flush_o),
      .flush_tag_o     (flat_flush_tag),
      .resolve_o       (resolve_o),
      .ld_req_o        (flat_ld_req),
      .ld_rsp_i        (flat_ld_rsp),
      .ld_fill_i       (ld_fill_i),
      .st_req_o        (st_req_o),
      .st_rsp_i        (st_rsp_i),
      .st_done_i       (st_done_i),
      .inval_i         (inval_i),
      .atomic_wr_i     (atomic_wr_i)
  );

endmodule
