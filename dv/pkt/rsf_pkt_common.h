#ifndef RSF_PKT_COMMON_H
#define RSF_PKT_COMMON_H

#define PORTS 64
#define CLASSES 2
#define BEAT_BYTES 16
#define CELL_BEATS 7
#define CELL_BYTES 128
#define HEADER_BYTES 16
#define PAYLOAD_BYTES 112
#define MIN_BYTES 64
#define LIMIT_BYTES 9216
#define LIMIT_CELLS 83
#define MAX_ERRORS_SHOWN 20

void pkt_error(const char *what, int a, int b, int c);

#endif
