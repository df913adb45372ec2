+incdir+rtl/include
-y rtl/core
-y rtl/ram
+libext+.v
rtl/core/dfc_reset_copy.v
rtl/core/dfc_parser.v
rtl/core/dfc_parse_l2.v
rtl/core/dfc_parse_ip.v
rtl/core/dfc_parse_ext.v
rtl/core/dfc_parse_l4.v
rtl/core/dfc_parse_tunnel.v
rtl/core/dfc_parse_tunnel_ext.v
rtl/core/dfc_parse_pick.v
dv/checkers/pkg/dfc_check_pkg.sv
dv/checkers/dfc_parser_checker.sv
