// One command as the host sees it, with its buffers and expected outcome

class tb_ns_data;
  int nsid;
  longint unsigned nsze;
  int unsigned block;
  bit [511:0] lines[longint unsigned];
  // separate metadata: ms bytes per block, keyed by byte in the namespace's metadata
  int unsigned ms;
  byte unsigned meta[longint unsigned];
  // metadata interleaved with the data, and the protection information format
  bit extended;
  int unsigned pi_type;
  bit pi_first;

  function new(int nsid, longint unsigned nsze, int unsigned block);
    this.nsid = nsid;
    this.nsze = nsze;
    this.block = block;
  endfunction

  // Media content at start, known to the back end and the model alike
  function bit [511:0] initial_line(longint unsigned key);
    bit [511:0] v;
    for (int i = 0; i < 16; i++) v[32*i+:32] = mix32({8'hA5, nsid[7:0], key[43:0], i[3:0]});
    return v;
  endfunction

  function bit [511:0] get_line(longint unsigned offset);
    longint unsigned key = offset >> 6;
    if (lines.exists(key)) return lines[key];
    return initial_line(key);
  endfunction

  function void put_line(longint unsigned offset, bit [511:0] v);
    lines[offset>>6] = v;
  endfunction

  function void copy_from(tb_ns_data other);
    lines = other.lines;
    meta = other.meta;
  endfunction

  function byte unsigned get_meta(longint unsigned k);
    bit [31:0] v;
    if (meta.exists(k)) return meta[k];
    v = mix32({8'h3D, nsid[7:0], k[47:0]});
    return v[7:0];
  endfunction
endclass

typedef class tb_pi_info;

typedef enum int {
  PrpAuto,
  PrpOne,
  PrpTwo,
  PrpList
} tb_prp_mode_e;

class tb_cmd;
  static int next_serial = 1;
  int serial;
  string name;

  // placement
  int sqid;
  int slot;
  tnv_pkg::tnv_sqe_t sqe;
  bit admin;

  // host buffers in transfer order
  longint unsigned nbytes;
  longint unsigned seg_addr[$];
  int unsigned seg_len[$];
  // SGL bit buckets: bytes of the transfer that no host buffer receives
  bit seg_bucket[$];
  // separate metadata buffers in transfer order, and the bytes a Write sends
  longint unsigned meta_len;
  longint unsigned meta_addr[$];
  longint unsigned meta_seg_len[$];
  byte unsigned meta_wdata[];
  longint unsigned list_pages[$];
  int region_ids[$];
  bit data_to_host;
  byte unsigned wdata[];

  // expectation
  bit [2:0] exp_sct;
  bit [7:0] exp_sc;
  bit [31:0] exp_dw0;
  bit check_dw0;
  bit any_status;
  bit [10:0] alt_status[$];
  bit exp_cid_ffff;
  bit done_status;
  bit exp_dnr;
  bit check_data = 1;
  bit no_completion;
  bit fixed_cid;
  bit corrupt;
  // protection information expectations, null for a command without them
  tb_pi_info pi;
  // cover points: SGL descriptor kinds the walk passed, in the SQE [0] and in segments [1],
  // and the stage of an Abort's target when the Abort was placed
  bit [1:0][3:0] sgl_kinds;
  int abort_stage = -1;

  // result
  bit submitted;
  bit done;
  tnv_pkg::tnv_status_t status;
  bit [31:0] dw0;
  longint unsigned t_submit;
  longint unsigned t_doorbell;
  longint unsigned t_done;
  // cycle the completion entry's data reached host memory, and its address
  longint unsigned t_cqe;
  longint unsigned cqe_addr;
  // SQHD of the entry, and whether the consumed head had moved past the command's slot by then
  int unsigned cqe_sqhd;
  bit cqe_slot_consumed;

  function new(string name = "");
    serial = next_serial++;
    this.name = name;
    sqe = '0;
  endfunction

  function bit [63:0] slba();
    return {sqe.cdw11, sqe.cdw10};
  endfunction

  function int unsigned nlb();
    return sqe.cdw12[15:0] + 1;
  endfunction

  function void expect_status(bit [2:0] sct, bit [7:0] sc);
    exp_sct = sct;
    exp_sc = sc;
  endfunction

  function void allow_status(bit [2:0] sct, bit [7:0] sc);
    alt_status.push_back({sct, sc});
  endfunction

  function bit status_ok();
    if (any_status) return 1;
    if (status.sct == exp_sct && status.sc == exp_sc) return 1;
    foreach (alt_status[i]) if ({status.sct, status.sc} == alt_status[i]) return 1;
    return 0;
  endfunction

  function bit succeeded();
    return status.sct == 0 && status.sc == 0;
  endfunction

  function string describe();
    return $sformatf("%s#%0d opc %02h sq %0d slot %0d cid %04h nsid %0d slba %0d nlb %0d bytes %0d",
                     name, serial, sqe.opc, sqid, slot, sqe.cid, sqe.nsid, slba(), nlb(), nbytes);
  endfunction
endclass

class tb_bytes;
  byte unsigned b[];
endclass

// Media as the back end holds it, and data the firmware took from the host
tb_ns_data be_store[int];
tb_bytes fw_rx[int];
