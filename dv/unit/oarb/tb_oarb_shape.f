rtl/common/rdg_pkg.sv
-f rtl/common.f
-f rtl/macros.f
-f rtl/departure_units.f
dv/unit/common/rdg_unit_check_pkg.sv
dv/unit/oarb/rdg_oarb_shaper_props.sv
dv/unit/oarb/rdg_oarb_drained_props.sv
+incdir+dv/unit/oarb
dv/unit/oarb/tb_oarb_shape.sv
