// Maintained bank port checker binding

bind kh_maint_bank kh_maint_bank_checker #(
    .ROW_WIDTH(ROW_WIDTH),
    .WIDTH    (WIDTH)
) u_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .unit_bank_maint          (unit_bank_maint),
    .bank_unit_request_ready  (bank_unit_request_ready),
    .unit_bank_request_taken  (unit_bank_request_taken),
    .bank_unit_response_valid (bank_unit_response_valid),
    .bank_unit_response       (bank_unit_response),
    .bank_unit_offline_ready  (bank_unit_offline_ready),
    .bank_unit_error          (bank_unit_error),
    .unit_bank_lookup_valid_p0(unit_bank_lookup_valid_p0),
    .unit_bank_write_valid    (unit_bank_write_valid),
    .bank_unit_write_ready    (bank_unit_write_ready),
    .bank_ram_enable          (bank_ram_enable),
    .bank_ram_write_enable    (bank_ram_write_enable),
    .bank_ram_address         (bank_ram_address),
    .bank_ram_write_data      (bank_ram_write_data),
    .request_targets          (request_targets),
    .request_access           (request_access),
    .request_drop             (request_drop),
    .request_offline          (request_offline),
    .lookup_offline           (lookup_offline),
    .lookup_read              (lookup_read),
    .write_offline            (write_offline),
    .write_fire               (write_fire),
    .bank_held                (bank_held),
    .writeback_valid_q        (writeback_valid_q),
    .lookup_read_q            (lookup_read_q),
    .copy_offline             (copy_offline),
    .copy_q                   (copy_q)
);
