// Shared testbench functions

package yr_tb_pkg;
  import yr_pkg::*;

  // Give the attributes of a class from the settings, written apart from the design
  function automatic axi_attr_t expected_attr(axi_attr_cfg_t cfg, access_sel_t sel);
    axi_attr_t attr;
    case (sel.kind)
      ACCESS_OPERAND: attr = cfg.kind[0];
      ACCESS_TABLE:   attr = cfg.kind[1];
      ACCESS_SAVE:    attr = cfg.kind[2];
      ACCESS_RING:    attr = cfg.kind[3];
      default:        attr = cfg.kind[4];
    endcase
    if (sel.urgent) attr.qos = cfg.urgent_qos;
    return attr;
  endfunction

endpackage
