rtl/model/ebc_model_eval.sv
