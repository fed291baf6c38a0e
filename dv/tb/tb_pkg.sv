// Classes of the top-level testbench
package tb_pkg;

`ifdef TB_ENTERPRISE
  localparam bit TbEnterprise = 1'b1;
  // measurement names of the enterprise build carry its name
  localparam string build_suffix = "_enterprise";
`else
  localparam bit TbEnterprise = 1'b0;
  localparam string build_suffix = "";
`endif

  `include "tb_util.svh"
  `include "tb_mem.svh"
  `include "tb_cmd.svh"
  `include "tb_model.svh"

  tb_sparse_mem host_mem;
  tb_sparse_mem buf_mem;
  tb_region_map regions;
  tb_model model;

  typedef class tb_cover;
  tb_cover cover_points;

  `include "tb_pi.svh"
  `include "tb_backend.svh"
  `include "tb_host.svh"

  // Reset requests from the tests, carried out by tb_top
  int unsigned reset_request;

  `include "tb_build.svh"
  `include "tb_sgl.svh"
  `include "tb_cover.svh"
  `include "tb_tests.svh"

endpackage
