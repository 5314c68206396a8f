// Checker of every brd_vnu
bind brd_vnu brd_vnu_checker u_vnu_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .mem_vnu_valid    (mem_vnu_valid),
    .mem_vnu_cmd      (mem_vnu_cmd),
    .cnu_vnu_old_valid(cnu_vnu_old_valid),
    .cnu_vnu_old      (cnu_vnu_old),
    .vnu_cnu_valid    (vnu_cnu_valid),
    .vnu_cnu_cmd      (vnu_cnu_cmd),
    .vnu_cnu_list     (vnu_cnu_list),
    .cnu_vnu_new_valid(cnu_vnu_new_valid),
    .cnu_vnu_new_ctx  (cnu_vnu_new_ctx),
    .vnu_mem_valid    (vnu_mem_valid),
    .vnu_mem_ctx      (vnu_mem_ctx),
    .vnu_hd_valid     (vnu_hd_valid),
    .vnu_hd_ctx       (vnu_hd_ctx),
    .offset_q         (offset_q),
    .ext_write_valid  (ext_write_valid),
    .ext_write_data   (ext_write_data),
    .ext_bank_write   (ext_bank_write),
    .ext_bank_read    (ext_bank_read)
);
