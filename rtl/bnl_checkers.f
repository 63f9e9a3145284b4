-f rtl/common/common_checkers.f
-f rtl/port/port_checkers.f
-f rtl/ingress/ingress_checkers.f
-f rtl/bufmgr/bufmgr_checkers.f
-f rtl/tables/tables_checkers.f
-f rtl/fwd/fwd_checkers.f
-f rtl/editor/editor_checkers.f
-f rtl/sup/sup_checkers.f
-f rtl/mgmt/mgmt_checkers.f
-f rtl/top/top_checkers.f
