rtl/common/rdg_pkg.sv
-f rtl/common.f
-f rtl/arrival_units.f
-f rtl/mcam.f
-f rtl/qm.f
-f rtl/departure_units.f
-f rtl/credit_units.f
-f rtl/drain.f
rtl/top/rdg_cicq.sv
