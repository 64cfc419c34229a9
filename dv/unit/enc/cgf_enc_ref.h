/* Bit-serial product encoder and code checks for the transmit tests */
#ifndef CGF_ENC_REF_H
#define CGF_ENC_REF_H

#include <stdint.h>

#define ER_M 10
#define ER_Q 1023
#define ER_PAR 30
#define ER_ROWS 1016
#define ER_COLS 1023
#define ER_IROWS 986
#define ER_ICOLS 993
#define ER_VZ 154
#define ER_WORD 512
#define ER_INFO_WORDS 1912
#define ER_INFO_BITS (ER_INFO_WORDS * ER_WORD)
#define ER_STREAM_BITS 65536
#define ER_STREAM_WORDS (ER_STREAM_BITS / ER_WORD)
#define ER_CODE_PAR_BITS 60270

#ifdef __cplusplus
extern "C" {
#endif

/* Info bits and stream bits are one byte per bit, in transmission order */
void er_setup(void);
void er_encode(const uint8_t *info, uint8_t *stream);
int er_check_code(const uint8_t *info, const uint8_t *stream, int verbose);

#ifdef __cplusplus
}
#endif

#endif
