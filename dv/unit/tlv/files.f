-f rtl/rpe.f
dv/unit/tlv/tb_tlv.sv
