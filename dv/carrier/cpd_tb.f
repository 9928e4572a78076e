-f rtl/common/common.f
-f rtl/carrier/carrier.f
dv/carrier/tb_carrier_cpd.sv
