// SECDED checker on every decoder of the bench

bind sng_secded_dec sng_secded_chk #(
    .DATA_W(DATA_W)
) u_chk (
    .code         (code),
    .data         (data),
    .code_fixed   (code_fixed),
    .corrected    (corrected),
    .uncorrectable(uncorrectable)
);
