#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* byte-serial reflected crc-32 without the seed or final inversion */
uint32_t tb_crc_byte(uint32_t crc, uint8_t value) {
  crc ^= value;
  for (int bit = 0; bit < 8; bit++) {
    crc = (crc & 1u) ? (crc >> 1) ^ 0xEDB88320u : (crc >> 1);
  }
  return crc;
}

#ifdef __cplusplus
}
#endif
