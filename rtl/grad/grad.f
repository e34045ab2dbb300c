rtl/grad/asw_grad_pkg.sv
rtl/grad/asw_grad_front.sv
rtl/grad/asw_grad_iload.sv
rtl/grad/asw_grad_jtag.sv
rtl/grad/asw_grad_gather.sv
rtl/grad/asw_grad_sums.sv
rtl/grad/asw_grad.sv
