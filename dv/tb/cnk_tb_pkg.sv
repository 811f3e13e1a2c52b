// Helpers shared by the unit benches
package cnk_tb_pkg;

  import cnk_pkg::*;

  // Size and feature lines of a selection or post bench config.txt. Returns 0
  // for a name the benches do not know.
  function automatic bit set_feature_field(inout cnk_desc_t desc, input string name,
                                           input int value);
    case (name)
      "width":      desc.width = COL_W'(value);
      "height":     desc.height = ROW_W'(value);
      "dmin":       desc.dmin = DINT_W'(value);
      "groups":     desc.groups = GROUP_W'(value);
      "subpix_en":  desc.subpix_en = 1'(value);
      "uniq_en":    desc.uniq_en = 1'(value);
      "lr_en":      desc.lr_en = 1'(value);
      "median_en":  desc.median_en = 1'(value);
      "conf_en":    desc.conf_en = 1'(value);
      "uniq_ratio": desc.uniq_ratio = 4'(value);
      "lr_thresh":  desc.lr_thresh = 2'(value);
      "conf_shift": desc.conf_shift = 4'(value);
      default:      return 1'b0;
    endcase
    return 1'b1;
  endfunction

endpackage
