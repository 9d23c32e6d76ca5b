rtl/job_ctrl/tcn_job_regs.sv
rtl/job_ctrl/tcn_job_validate.sv
rtl/job_ctrl/tcn_job_queue.sv
rtl/job_ctrl/tcn_job_ctrl.sv
