// Unit checkers bound inside the build S top level

bind bmcd_csr bmcd_csr_checker csr_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .PSEL   (PSEL),
    .PENABLE(PENABLE),
    .PWRITE (PWRITE),
    .PADDR  (PADDR),
    .PWDATA (PWDATA),
    .PSTRB  (PSTRB),
    .PREADY (PREADY),
    .PRDATA (PRDATA),
    .PSLVERR(PSLVERR)
);

bind bmcd_plan bmcd_plan_checker plan_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .frame_start(frame_start),
    .cutoff     (cutoff),
    .shadow_bank(shadow_bank),
    .issue_bank (issue_bank),
    .pending    (pending_reg),
    .taken      (taken_reg),
    .desc_valid (desc_valid),
    .desc       (desc)
);
