// Usable state of every port as seen by the core units.
interface bnl_link_if;
  import bnl_pkg::*;

  port_mask_t up;  // enabled, out of reset, link good
  port_mask_t good;  // out of reset, link good, enabled or not

  modport src(output up, good);
  modport dst(input up, good);
endinterface
