rtl/predict/gfbc_predict_channel.sv
rtl/predict/gfbc_predict_result.sv
rtl/predict/gfbc_predict.sv
