rtl/resp/mbst_resp_channel.sv
rtl/resp/mbst_resp.sv
