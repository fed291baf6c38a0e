// Shared configuration, widths, codes and inter-unit structs
package tnv_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned num_fn;
    int unsigned num_q;
    int unsigned num_tags;
    int unsigned num_vec;
    int unsigned num_ns;
    int unsigned num_walks;
    int unsigned fn_walks;
    int unsigned chase_walks;
    int unsigned num_rid;
    int unsigned rob_beats;
    int unsigned fetch_max;
    int unsigned fetch_reads;
    int unsigned max_segs;
    int unsigned max_burst;
    int unsigned mdts_bytes;
    bit has_pi;
    bit has_fn;
  } tnv_cfg_t;

  localparam tnv_cfg_t TNV_CLIENT = '{
      num_fn: 1,
      num_q: 65,
      num_tags: 256,
      num_vec: 65,
      num_ns: 8,
      num_walks: 16,
      fn_walks: 16,
      chase_walks: 4,
      num_rid: 128,
      rob_beats: 1024,
      fetch_max: 8,
      fetch_reads: 32,
      max_segs: 64,
      max_burst: 128,
      mdts_bytes: 262144,
      has_pi: 1'b0,
      has_fn: 1'b0
  };

  localparam tnv_cfg_t TNV_ENTERPRISE = '{
      num_fn: 32,
      num_q: 544,
      num_tags: 1024,
      num_vec: 544,
      num_ns: 32,
      num_walks: 16,
      fn_walks: 8,
      chase_walks: 4,
      num_rid: 128,
      rob_beats: 1024,
      fetch_max: 8,
      fetch_reads: 32,
      max_segs: 64,
      max_burst: 128,
      mdts_bytes: 262144,
      has_pi: 1'b1,
      has_fn: 1'b1
  };

  // Transfers of one function that tnv_cmd may have between its pick and
  // tnv_dptr, for which tnv_dptr keeps room in the function's deferred share
  localparam int unsigned XferInFlight = 4;

  // Field widths, sized for the largest build
  localparam int unsigned FnW = 5;
  localparam int unsigned QidW = 10;
  localparam int unsigned TagW = 10;
  localparam int unsigned VecW = 10;
  localparam int unsigned NsW = 5;
  localparam int unsigned QptrW = 16;
  localparam int unsigned QcntW = 17;
  localparam int unsigned CidW = 16;
  localparam int unsigned HaddrW = 64;
  localparam int unsigned BaddrW = 40;
  localparam int unsigned LenW = 32;
  localparam int unsigned CtxW = 32;
  localparam int unsigned WalkW = 4;
  localparam int unsigned DataW = 512;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned SqeW = 512;
  localparam int unsigned CqeW = 128;

  // AXI widths
  localparam int unsigned AxilAddrW = 16;
  localparam int unsigned AxilDataW = 32;
  localparam int unsigned HostIdW = 7;
  localparam int unsigned BufIdW = 2;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExokay = 2'b01;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;

  localparam logic [1:0] AxiBurstIncr = 2'b01;

  // AXI4-Lite request and response
  typedef struct packed {
    logic [AxilAddrW-1:0] addr;
    logic [2:0] prot;
    logic [FnW-1:0] user;
  } tnv_axil_ax_t;

  typedef struct packed {
    logic aw_valid;
    tnv_axil_ax_t aw;
    logic w_valid;
    logic [AxilDataW-1:0] w_data;
    logic [AxilDataW/8-1:0] w_strb;
    logic b_ready;
    logic ar_valid;
    tnv_axil_ax_t ar;
    logic r_ready;
  } tnv_axil_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic b_valid;
    logic [1:0] b_resp;
    logic ar_ready;
    logic r_valid;
    logic [AxilDataW-1:0] r_data;
    logic [1:0] r_resp;
  } tnv_axil_rsp_t;

  // AXI4 512-bit request and response, host side
  typedef struct packed {
    logic [HostIdW-1:0] id;
    logic [HaddrW-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [3:0] cache;
    logic [2:0] prot;
  } tnv_host_ax_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
    logic last;
  } tnv_axi_w_t;

  typedef struct packed {
    logic [HostIdW-1:0] id;
    logic [1:0] resp;
  } tnv_host_b_t;

  typedef struct packed {
    logic [HostIdW-1:0] id;
    logic [DataW-1:0] data;
    logic [1:0] resp;
    logic last;
  } tnv_host_r_t;

  typedef struct packed {
    logic aw_valid;
    tnv_host_ax_t aw;
    logic w_valid;
    tnv_axi_w_t w;
    logic b_ready;
    logic ar_valid;
    tnv_host_ax_t ar;
    logic r_ready;
  } tnv_host_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic b_valid;
    tnv_host_b_t b;
    logic ar_ready;
    logic r_valid;
    tnv_host_r_t r;
  } tnv_host_rsp_t;

  // AXI4 512-bit request and response, data buffer side
  typedef struct packed {
    logic [BufIdW-1:0] id;
    logic [BaddrW-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
  } tnv_buf_ax_t;

  typedef struct packed {
    logic [BufIdW-1:0] id;
    logic [1:0] resp;
  } tnv_buf_b_t;

  typedef struct packed {
    logic [BufIdW-1:0] id;
    logic [DataW-1:0] data;
    logic [1:0] resp;
    logic last;
  } tnv_buf_r_t;

  typedef struct packed {
    logic aw_valid;
    tnv_buf_ax_t aw;
    logic w_valid;
    tnv_axi_w_t w;
    logic b_ready;
    logic ar_valid;
    tnv_buf_ax_t ar;
    logic r_ready;
  } tnv_buf_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic b_valid;
    tnv_buf_b_t b;
    logic ar_ready;
    logic r_valid;
    tnv_buf_r_t r;
  } tnv_buf_rsp_t;

  // Completion status field, DW3 bits 31:17
  typedef struct packed {
    logic dnr;
    logic more;
    logic [1:0] crd;
    logic [2:0] sct;
    logic [7:0] sc;
  } tnv_status_t;

  localparam logic [2:0] SctGeneric = 3'h0;
  localparam logic [2:0] SctCmdSpecific = 3'h1;
  localparam logic [2:0] SctMediaIntegrity = 3'h2;

  // Generic command status
  localparam logic [7:0] ScSuccess = 8'h00;
  localparam logic [7:0] ScInvalidOpcode = 8'h01;
  localparam logic [7:0] ScInvalidField = 8'h02;
  localparam logic [7:0] ScCmdIdConflict = 8'h03;
  localparam logic [7:0] ScDataXferError = 8'h04;
  localparam logic [7:0] ScPowerLoss = 8'h05;
  localparam logic [7:0] ScInternalError = 8'h06;
  localparam logic [7:0] ScAbortRequested = 8'h07;
  localparam logic [7:0] ScAbortSqDeleted = 8'h08;
  localparam logic [7:0] ScAbortFailedFused = 8'h09;
  localparam logic [7:0] ScAbortMissingFused = 8'h0A;
  localparam logic [7:0] ScInvalidNamespace = 8'h0B;
  localparam logic [7:0] ScCmdSeqError = 8'h0C;
  localparam logic [7:0] ScInvalidSglLastSeg = 8'h0D;
  localparam logic [7:0] ScInvalidSglCount = 8'h0E;
  localparam logic [7:0] ScInvalidSglDataLen = 8'h0F;
  localparam logic [7:0] ScInvalidSglMetaLen = 8'h10;
  localparam logic [7:0] ScInvalidSglType = 8'h11;
  localparam logic [7:0] ScInvalidPrpOffset = 8'h13;
  localparam logic [7:0] ScSglOffsetInvalid = 8'h16;
  localparam logic [7:0] ScLbaOutOfRange = 8'h80;
  localparam logic [7:0] ScCapacityExceeded = 8'h81;
  localparam logic [7:0] ScNsNotReady = 8'h82;

  // Command specific status
  localparam logic [7:0] ScCompletionQueueInvalid = 8'h00;
  localparam logic [7:0] ScInvalidQueueId = 8'h01;
  localparam logic [7:0] ScInvalidQueueSize = 8'h02;
  localparam logic [7:0] ScAbortLimitExceeded = 8'h03;
  localparam logic [7:0] ScAerLimitExceeded = 8'h05;
  localparam logic [7:0] ScInvalidInterruptVector = 8'h08;
  localparam logic [7:0] ScInvalidLbaFormat = 8'h0A;
  localparam logic [7:0] ScInvalidQueueDeletion = 8'h0C;
  localparam logic [7:0] ScFeatureNotSaveable = 8'h0D;
  localparam logic [7:0] ScConflictingAttributes = 8'h80;
  localparam logic [7:0] ScInvalidProtectionInfo = 8'h81;

  // Media and data integrity status
  localparam logic [7:0] ScWriteFault = 8'h80;
  localparam logic [7:0] ScUnrecoveredRead = 8'h81;
  localparam logic [7:0] ScGuardCheck = 8'h82;
  localparam logic [7:0] ScAppTagCheck = 8'h83;
  localparam logic [7:0] ScRefTagCheck = 8'h84;
  localparam logic [7:0] ScCompareFailure = 8'h85;

  // Opcodes
  localparam logic [7:0] OpcFlush = 8'h00;
  localparam logic [7:0] OpcWrite = 8'h01;
  localparam logic [7:0] OpcRead = 8'h02;
  localparam logic [7:0] OpcCompare = 8'h05;
  localparam logic [7:0] OpcWriteZeroes = 8'h08;
  localparam logic [7:0] OpcDsm = 8'h09;

  localparam logic [7:0] OpcDeleteIoSq = 8'h00;
  localparam logic [7:0] OpcCreateIoSq = 8'h01;
  localparam logic [7:0] OpcDeleteIoCq = 8'h04;
  localparam logic [7:0] OpcCreateIoCq = 8'h05;
  localparam logic [7:0] OpcAbort = 8'h08;
  localparam logic [7:0] OpcSetFeatures = 8'h09;
  localparam logic [7:0] OpcGetFeatures = 8'h0A;
  localparam logic [7:0] OpcAsyncEventReq = 8'h0C;

  localparam logic [7:0] FidArbitration = 8'h01;
  localparam logic [7:0] FidNumQueues = 8'h07;
  localparam logic [7:0] FidIntCoalescing = 8'h08;
  localparam logic [7:0] FidIntVectorConfig = 8'h09;
  localparam logic [7:0] FidAsyncEventConfig = 8'h0B;

  // Submission queue entry
  typedef struct packed {
    logic [31:0] cdw15;
    logic [31:0] cdw14;
    logic [31:0] cdw13;
    logic [31:0] cdw12;
    logic [31:0] cdw11;
    logic [31:0] cdw10;
    logic [63:0] dptr2;
    logic [63:0] dptr1;
    logic [63:0] mptr;
    logic [63:0] rsvd;
    logic [31:0] nsid;
    logic [15:0] cid;
    logic [1:0] psdt;
    logic [3:0] rsvd_cdw0;
    logic [1:0] fuse;
    logic [7:0] opc;
  } tnv_sqe_t;

  localparam logic [1:0] FuseNone = 2'b00;
  localparam logic [1:0] FuseFirst = 2'b01;
  localparam logic [1:0] FuseSecond = 2'b10;

  // Completion queue entry
  typedef struct packed {
    tnv_status_t status;
    logic phase;
    logic [CidW-1:0] cid;
    logic [15:0] sqid;
    logic [15:0] sqhd;
    logic [31:0] dw1;
    logic [31:0] dw0;
  } tnv_cqe_t;

  // LBA format and protection settings of one namespace
  typedef struct packed {
    logic [3:0] lbads;
    logic [4:0] ms;
    logic extended;
    logic [2:0] pi_type;
    logic pi_first;
  } tnv_lbaf_t;

  // PRACT with 8 bytes of metadata on a format with PI: the block makes and
  // strips the PI, and the host moves no metadata
  /* verilator lint_off UNUSEDSIGNAL */  // the block size and layout fields play no part
  function automatic logic pract_hides_pi(input tnv_lbaf_t f, input logic pract);
    return (f.pi_type != 3'd0) && pract && (f.ms == 5'd8);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Back-end messages
  typedef enum logic [3:0] {
    BeCommand = 4'h0,
    BeAdmin = 4'h1,
    BeTransferDone = 4'h2,
    BeFlrDone = 4'h3,
    BeShutdown = 4'h4,
    BeFlush = 4'h5,
    BeEventAck = 4'h6
  } tnv_be_req_kind_e;

  typedef struct packed {
    tnv_be_req_kind_e kind;
    logic [TagW-1:0] tag;
    logic [FnW-1:0] fn;
    logic linked;
    logic [TagW-1:0] link_tag;
    tnv_status_t status;
    logic [31:0] xfer_len;
    tnv_sqe_t sqe;
  } tnv_be_req_t;

  typedef enum logic [3:0] {
    BeGrant = 4'h0,
    BeDone = 4'h1,
    BeNsConfig = 4'h2,
    BeFnConfig = 4'h3,
    BeMsixControl = 4'h4,
    BeFlrRequest = 4'h5,
    BeEventRaise = 4'h6,
    BeFlushDone = 4'h7,
    BeShutdownDone = 4'h8,
    BeEventUnmask = 4'h9
  } tnv_be_rsp_kind_e;

  // Payload views of a back-end response
  typedef struct packed {
    logic [BaddrW-1:0] buf_addr;
    logic [LenW-1:0] xfer_len;
    logic [55:0] rsvd;
  } tnv_be_grant_t;

  typedef struct packed {
    tnv_status_t status;
    logic [31:0] dw0;
    logic [80:0] rsvd;
  } tnv_be_done_t;

  typedef struct packed {
    logic [NsW-1:0] ns_index;
    logic valid;
    logic [63:0] nsze;
    tnv_lbaf_t lbaf;
    logic [31:0] attach;
    logic [11:0] rsvd;
  } tnv_be_ns_t;

  typedef struct packed {
    logic [QidW-1:0] io_q_base;
    logic [QidW-1:0] io_q_count;
    logic [VecW-1:0] vec_base;
    logic [VecW-1:0] vec_count;
    logic [TagW:0] tag_quota;
    logic valid;
    logic [75:0] rsvd;
  } tnv_be_fn_t;

  typedef struct packed {
    logic msix_enable;
    logic fn_mask;
    logic [125:0] rsvd;
  } tnv_be_msix_t;

  typedef struct packed {
    logic [2:0] event_type;
    logic [7:0] event_info;
    logic [7:0] log_page;
    logic [108:0] rsvd;
  } tnv_be_event_t;

  typedef union packed {
    tnv_be_grant_t grant;
    tnv_be_done_t done;
    tnv_be_ns_t ns;
    tnv_be_fn_t fn_cfg;
    tnv_be_msix_t msix;
    tnv_be_event_t event_raise;
    logic [127:0] raw;
  } tnv_be_payload_t;

  typedef struct packed {
    tnv_be_rsp_kind_e kind;
    logic [TagW-1:0] tag;
    logic [FnW-1:0] fn;
    tnv_be_payload_t payload;
  } tnv_be_rsp_t;

  // Queue context operations
  typedef enum logic [3:0] {
    QopSqDoorbell = 4'h0,
    QopCqDoorbell = 4'h1,
    QopFetch = 4'h2,
    QopConsume = 4'h3,
    QopRewind = 4'h4,
    QopPost = 4'h5,
    QopReserve = 4'h6,
    QopCreateSq = 4'h7,
    QopCreateCq = 4'h8,
    QopDeleteSq = 4'h9,
    QopDeleteCq = 4'hA,
    QopClear = 4'hB,
    QopUnreserve = 4'hC
  } tnv_qop_e;

  typedef enum logic [2:0] {
    QsrcRegs = 3'd0,
    QsrcArb = 3'd1,
    QsrcCmd = 3'd2,
    QsrcCpl = 3'd3,
    QsrcRst = 3'd4
  } tnv_qsrc_e;

  typedef enum logic [2:0] {
    QerrNone = 3'd0,
    QerrInvalidDoorbell = 3'd1,
    QerrInvalidValue = 3'd2,
    QerrNoQueue = 3'd3,
    QerrInUse = 3'd4,
    QerrCqFull = 3'd5,
    QerrNoEffect = 3'd6
  } tnv_qerr_e;

  // The same request serves every operation; unused fields are don't-care.
  typedef struct packed {
    tnv_qop_e op;
    logic [QidW-1:0] sq;
    logic [QidW-1:0] cq;
    logic [FnW-1:0] fn;
    logic [QptrW-1:0] value;
    logic [QcntW-1:0] limit;
    logic pair;
    logic [HaddrW-1:0] base;
    logic [QptrW-1:0] qsize_m1;
    logic [VecW-1:0] vec;
    logic ien;
    logic [1:0] prio;
    logic [TagW-1:0] tag;
  } tnv_qop_t;

  typedef struct packed {
    tnv_qsrc_e src;
    tnv_qop_e op;
    tnv_qerr_e err;
    logic [QidW-1:0] sq;
    logic [QidW-1:0] cq;
    logic [FnW-1:0] fn;
    logic [QcntW-1:0] count;
    logic [QptrW-1:0] slot;
    logic [HaddrW-1:0] addr;
    logic wrap_split;
    logic phase;
    logic [QptrW-1:0] sqhd;
    logic [VecW-1:0] vec;
    logic ien;
    logic [1:0] prio;
    logic [QcntW-1:0] sq_avail;
    logic [QcntW-1:0] cq_credit;
    logic [TagW-1:0] tag;
  } tnv_qres_t;

  // Host reads through the reorder buffer
  typedef struct packed {
    logic [HaddrW-1:0] addr;
    logic [LenW-1:0] len;
    logic [FnW-1:0] fn;
    logic [CtxW-1:0] ctx;
  } tnv_hrd_req_t;

  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic [DataW-1:0] data;
    logic [5:0] first_byte;
    logic [6:0] byte_count;
    logic first;
    logic last;
    logic err;
  } tnv_hrd_beat_t;

  // SQE fetch context carried through the read engine
  typedef struct packed {
    logic [FnW-1:0] fn;
    logic rsvd;
    logic [QidW-1:0] sq;
    logic [QptrW-1:0] slot;
  } tnv_fetch_ctx_t;

  typedef struct packed {
    logic [HaddrW-1:0] addr;
    logic [3:0] count;
    logic [QidW-1:0] sq;
    logic [QptrW-1:0] slot;
    logic [FnW-1:0] fn;
  } tnv_fetch_req_t;

  // Host writes of completion entries and MSI-X messages
  typedef struct packed {
    logic [HaddrW-1:0] addr;
    logic [CqeW-1:0] data;
    logic msi;
    logic [FnW-1:0] fn;
  } tnv_hwr_req_t;

  typedef struct packed {
    logic msi;
    logic [FnW-1:0] fn;
    logic err;
  } tnv_hwr_rsp_t;

  // Transfer direction and protection control
  typedef enum logic [1:0] {
    DirNone = 2'd0,
    DirH2B = 2'd1,
    DirB2H = 2'd2,
    DirCompare = 2'd3
  } tnv_dir_e;

  typedef struct packed {
    tnv_lbaf_t lbaf;
    logic pract;
    logic [2:0] prchk;
    logic [31:0] ref_tag;
    logic [15:0] app_tag;
    logic [15:0] app_mask;
    logic [31:0] lba;
  } tnv_pi_ctl_t;

  // One granted transfer, from tnv_cmd to the walks and movers
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [FnW-1:0] fn;
    tnv_dir_e dir;
    logic [1:0] psdt;
    logic [63:0] dptr1;
    logic [63:0] dptr2;
    logic [63:0] mptr;
    logic [LenW-1:0] len;
    logic [LenW-1:0] meta_len;
    logic [BaddrW-1:0] buf_addr;
    tnv_pi_ctl_t pi;
  } tnv_xfer_t;

  // One host segment of a transfer, in transfer order
  typedef struct packed {
    logic [WalkW-1:0] walk;
    logic [TagW-1:0] tag;
    logic [HaddrW-1:0] addr;
    logic [LenW-1:0] len;
    logic first;
    logic last;
    logic meta;
    logic bucket;
    logic err;
    tnv_status_t status;
  } tnv_seg_t;

  // Grant handed from tnv_be to tnv_cmd
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [BaddrW-1:0] buf_addr;
    logic [LenW-1:0] xfer_len;
  } tnv_grant_t;

  // Transfer end, from the movers to tnv_be
  typedef struct packed {
    logic [TagW-1:0] tag;
    tnv_status_t status;
  } tnv_xdone_t;

  // Command hand-off from tnv_cmd to tnv_be
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [FnW-1:0] fn;
    logic admin;
    logic xfer;
    logic linked;
    logic [TagW-1:0] link_tag;
    logic [LenW-1:0] xfer_len;
    tnv_sqe_t sqe;
  } tnv_be_cmd_t;

  // Completion request to tnv_cpl
  typedef struct packed {
    logic has_tag;
    logic [TagW-1:0] tag;
    logic [QidW-1:0] sq;
    logic [CidW-1:0] cid;
    logic [FnW-1:0] fn;
    logic reserve;
    logic [31:0] dw0;
    tnv_status_t status;
  } tnv_cpl_req_t;

  // Where a tagged command goes after decode: to tnv_be on its own, as a half
  // of a fused pair, or nowhere, when tnv_cmd completes or executes it
  typedef enum logic [1:0] {
    RouteBackEnd = 2'd0,
    RouteFused = 2'd1,
    RouteLocal = 2'd2
  } tnv_tag_route_e;

  // Tag table entry written at decode
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [QidW-1:0] sq;
    logic [CidW-1:0] cid;
    logic [FnW-1:0] fn;
    tnv_tag_route_e route;
  } tnv_tagtab_t;

  // Register access routed from tnv_regs to another unit
  typedef struct packed {
    logic [FnW-1:0] fn;
    logic [AxilAddrW-1:0] addr;
    logic write;
    logic [AxilDataW-1:0] wdata;
    logic [AxilDataW/8-1:0] wstrb;
  } tnv_mmio_req_t;

  typedef struct packed {
    logic [AxilDataW-1:0] rdata;
    logic err;
  } tnv_mmio_rsp_t;

  // Asynchronous event raised towards the event logic
  localparam logic [2:0] AerTypeError = 3'd0;
  localparam logic [2:0] AerTypeSmart = 3'd1;
  localparam logic [2:0] AerTypeNotice = 3'd2;
  localparam logic [2:0] AerTypeIoCmdSet = 3'd6;
  localparam logic [2:0] AerTypeVendor = 3'd7;

  localparam logic [7:0] AerInfoInvalidDoorbell = 8'h00;
  localparam logic [7:0] AerInfoInvalidDoorbellValue = 8'h01;

  localparam logic [7:0] LogPageError = 8'h01;

  typedef struct packed {
    logic [FnW-1:0] fn;
    logic [2:0] event_type;
    logic [7:0] event_info;
    logic [7:0] log_page;
    logic unmask;
  } tnv_event_t;

  // Per-function controller settings from CC
  typedef struct packed {
    logic en;
    logic rdy;
    logic [2:0] ams;
    logic [3:0] iosqes;
    logic [3:0] iocqes;
    logic [1:0] shn;
  } tnv_fn_ctl_t;

  // Function sequences of tnv_rst. Disable and Shutdown start at a CC write,
  // Flr at FLR_REQUEST from firmware.
  typedef enum logic [1:0] {
    SeqDisable = 2'd0,
    SeqShutdown = 2'd1,
    SeqFlr = 2'd2
  } tnv_seq_e;

  typedef struct packed {
    tnv_seq_e kind;
    logic [FnW-1:0] fn;
  } tnv_seq_t;

  // Sequence messages between tnv_rst and tnv_be. Requests use the be_req
  // kinds FLUSH, SHUTDOWN and FLR_DONE; events use the be_rsp kinds
  // FLUSH_DONE, SHUTDOWN_DONE and FLR_REQUEST.
  typedef struct packed {
    tnv_be_req_kind_e kind;
    logic [FnW-1:0] fn;
  } tnv_seq_msg_t;

  typedef struct packed {
    tnv_be_rsp_kind_e kind;
    logic [FnW-1:0] fn;
  } tnv_seq_evt_t;

  // Abort and SQ deletion, from tnv_cmd to tnv_rst
  typedef enum logic {
    KillAbort = 1'b0,
    KillSqDelete = 1'b1
  } tnv_kill_e;

  typedef struct packed {
    tnv_kill_e kind;
    logic [FnW-1:0] fn;
    logic [QidW-1:0] sq;
    logic [CidW-1:0] cid;
  } tnv_kill_req_t;

  typedef struct packed {
    tnv_kill_e kind;
    logic hit;
  } tnv_kill_rsp_t;

  // One live tag to abort, from tnv_rst to tnv_be, and the back end state
  // that decided it. A direct tag's command goes to tnv_be on its own, so
  // tnv_be keeps a kill that comes before the command.
  typedef struct packed {
    logic [TagW-1:0] tag;
    tnv_status_t status;
    logic direct;
  } tnv_kill_tag_t;

  typedef enum logic [1:0] {
    KillMarked = 2'd0,
    KillLate = 2'd1,
    KillUnknown = 2'd2,
    KillPending = 2'd3
  } tnv_kill_res_e;

  typedef struct packed {
    logic [TagW-1:0] tag;
    tnv_kill_res_e res;
  } tnv_kill_tag_rsp_t;

  // Arbitration settings from Set Features
  typedef struct packed {
    logic [7:0] hpw;
    logic [7:0] mpw;
    logic [7:0] lpw;
    logic [2:0] ab;
  } tnv_arb_weights_t;

endpackage
