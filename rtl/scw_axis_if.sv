// ============================================================================
// scw_axis_if.sv : client block stream
// ============================================================================

interface scw_axis_if;
  import scw_pkg::*;

  logic [CLIENT_W-1:0] tdata;
  logic                tvalid;
  logic                tready;
  logic                tuser;

  modport src(
      output tdata,
      output tvalid,
      input tready,
      output tuser
  );

  modport dst(
      input tdata,
      input tvalid,
      output tready,
      input tuser
  );
endinterface
