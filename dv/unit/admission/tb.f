dv/unit/admission/tb_admission.sv
