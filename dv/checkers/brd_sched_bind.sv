// Checker binding for brd_sched
bind brd_sched brd_sched_checker u_brd_sched_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .term_sched_start       (term_sched_start),
    .term_sched_buffer      (term_sched_buffer),
    .term_sched_continue    (term_sched_continue),
    .term_sched_stop        (term_sched_stop),
    .sched_term_iter_done   (sched_term_iter_done),
    .mem_sched_retire_valid (mem_sched_retire_valid),
    .mem_sched_retire_seq   (mem_sched_retire_seq),
    .mem_sched_retire_layer (mem_sched_retire_layer),
    .mem_sched_retire_group (mem_sched_retire_group),
    .mem_sched_retire_column(mem_sched_retire_column),
    .out_sched_staging_free (out_sched_staging_free),
    .sched_cmd_valid        (sched_cmd_valid),
    .sched_cmd              (sched_cmd)
);
