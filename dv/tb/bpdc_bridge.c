/* ============================================================================
 * bpdc_bridge.c : DPI-C link between the testbench and the peers
 * ============================================================================
 *
 * The Python side runs as a child process and directs the test. Each line is
 * one message of space-separated words, numbers in decimal unless noted.
 *
 *   From Python                   Meaning
 *   WAIT n                        run n core cycles, then answer NOW
 *   RX hex [err [gap]]            queue a receive frame (hex bytes), err sets
 *                                 tuser on the last beat, gap idle beats after
 *   APBW addr data [strb]         APB write (hex), strobes 0xf unless given,
 *                                 answered by APBW
 *   APBR addr                     APB read (hex), answered by APBR
 *   RESET core|mac|both cycles [beat]
 *                                 assert the reset for that many core cycles,
 *                                 beside the commands that follow; with beat,
 *                                 once an open transmit frame has that many
 *                                 beats taken, answered by NOW
 *   TREADY always|random P|stall N [beat]
 *                                 transmit ready pattern (P percent high, or
 *                                 low for N MAC cycles, then back as before);
 *                                 a stall with beat starts once an open
 *                                 transmit frame has that many beats taken,
 *                                 answered by NOW
 *   PPSIN n                       raise pps_i at the next core edge for n
 *                                 cycles, answered by NOW with that edge
 *   DONE pass|fail text           end of test, text is the final line
 *
 *   To Python                     Meaning
 *   NOW cycle                     answer to WAIT
 *   TX cycle hex abort last shown transmit frame, cycles of its first and
 *                                 last beats taken and of the first
 *                                 presentation of its last beat
 *   APBR addr data err cycle      read result (hex address and data), cycle
 *                                 in which the access completed
 *   APBW addr err cycle           write result (hex address)
 *   IRQ level cycle               irq_o changed
 *   PPS cycle                     rising edge of pps_o
 *   RXEND cycle cut               a receive frame left the MAC model, in the
 *                                 order queued: cycle of the edge that took
 *                                 its last beat, cut 1 if a MAC reset cut it
 */

#include <errno.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/types.h>
#include <sys/wait.h>
#include <unistd.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ----------------------------------------------------------------------------
 * Commands
 * ------------------------------------------------------------------------- */

enum {
  CMD_ERROR  = -1,
  CMD_WAIT   = 0,
  CMD_RX     = 1,
  CMD_APBW   = 2,
  CMD_APBR   = 3,
  CMD_RESET  = 4,
  CMD_TREADY = 5,
  CMD_DONE   = 6,
  CMD_PPSIN  = 7
};

#define FRAME_MAX 16384
#define LINE_MAX_BYTES (4 * FRAME_MAX)

static FILE   *to_peer;
static FILE   *from_peer;
static FILE   *pcap;
static pid_t   peer_pid;
static char    line[LINE_MAX_BYTES];
static char    done_text[1024];

static uint8_t rx_frame[FRAME_MAX];
static int     rx_length;

static uint8_t tx_frame[FRAME_MAX];
static int     tx_length;
static char    tx_hex[2 * FRAME_MAX + 1];

/* ----------------------------------------------------------------------------
 * Capture file
 * ------------------------------------------------------------------------- */

static void put32(FILE *file, uint32_t value) { fwrite(&value, 4, 1, file); }
static void put16(FILE *file, uint16_t value) { fwrite(&value, 2, 1, file); }

/* Nanosecond pcap in host order, Ethernet link type */
static void pcap_open(const char *path) {
  pcap = fopen(path, "wb");
  if (!pcap) {
    fprintf(stderr, "bridge: cannot open %s: %s\n", path, strerror(errno));
    return;
  }
  put32(pcap, 0xA1B23C4Du);
  put16(pcap, 2);
  put16(pcap, 4);
  put32(pcap, 0);
  put32(pcap, 0);
  put32(pcap, 65535);
  put32(pcap, 1);
}

static void pcap_write(uint64_t time_ps, const uint8_t *data, int length) {
  uint64_t ns = time_ps / 1000u;
  if (!pcap) return;
  put32(pcap, (uint32_t)(ns / 1000000000u));
  put32(pcap, (uint32_t)(ns % 1000000000u));
  put32(pcap, (uint32_t)length);
  put32(pcap, (uint32_t)length);
  fwrite(data, 1, (size_t)length, pcap);
  fflush(pcap);
}

/* ----------------------------------------------------------------------------
 * Peer process
 * ------------------------------------------------------------------------- */

int bpdc_bridge_open(const char *script, const char *test, int seed,
                     const char *pcap_path, const char *params) {
  int down[2];
  int up[2];
  char seed_text[32];
  char fds[64];

  if (pipe(down) != 0 || pipe(up) != 0) return -1;
  snprintf(seed_text, sizeof seed_text, "%d", seed);

  peer_pid = fork();
  if (peer_pid < 0) return -1;

  if (peer_pid == 0) {
    close(down[1]);
    close(up[0]);
    snprintf(fds, sizeof fds, "%d,%d", down[0], up[1]);
    setenv("BPDC_BRIDGE_FDS", fds, 1);
    setenv("PYTHONUNBUFFERED", "1", 1);
    setenv("PYTHONDONTWRITEBYTECODE", "1", 1);
    execlp("python3", "python3", script, "--test", test, "--seed", seed_text,
           "--pcap", pcap_path, "--params", params, (char *)NULL);
    fprintf(stderr, "bridge: cannot start python3: %s\n", strerror(errno));
    _exit(127);
  }

  close(down[0]);
  close(up[1]);
  to_peer = fdopen(down[1], "w");
  from_peer = fdopen(up[0], "r");
  pcap_open(pcap_path);
  return (to_peer && from_peer) ? 0 : -1;
}

void bpdc_bridge_close(void) {
  int status;
  if (to_peer) fclose(to_peer);
  if (from_peer) fclose(from_peer);
  if (pcap) fclose(pcap);
  to_peer = from_peer = pcap = NULL;
  if (peer_pid > 0) {
    waitpid(peer_pid, &status, 0);
    peer_pid = 0;
  }
}

static void send_line(const char *text) {
  if (!to_peer) return;
  fputs(text, to_peer);
  fputc('\n', to_peer);
  fflush(to_peer);
}

/* ----------------------------------------------------------------------------
 * Messages from the peer
 * ------------------------------------------------------------------------- */

static int hex_nibble(int c) {
  if (c >= '0' && c <= '9') return c - '0';
  if (c >= 'a' && c <= 'f') return c - 'a' + 10;
  if (c >= 'A' && c <= 'F') return c - 'A' + 10;
  return -1;
}

static int parse_frame(const char *hex) {
  int length = 0;
  while (hex[0] && hex[1] && length < FRAME_MAX) {
    int high = hex_nibble(hex[0]);
    int low = hex_nibble(hex[1]);
    if (high < 0 || low < 0) break;
    rx_frame[length++] = (uint8_t)(high << 4 | low);
    hex += 2;
  }
  return length;
}

int bpdc_bridge_next(long long *arg0, long long *arg1, long long *arg2) {
  char word[32];
  char *rest;
  int used = 0;

  *arg0 = *arg1 = *arg2 = 0;
  if (!from_peer || !fgets(line, sizeof line, from_peer)) {
    snprintf(done_text, sizeof done_text, "peer process ended without DONE");
    return CMD_ERROR;
  }
  line[strcspn(line, "\r\n")] = '\0';
  if (sscanf(line, "%31s%n", word, &used) != 1) return CMD_ERROR;
  rest = line + used;

  if (!strcmp(word, "WAIT")) {
    *arg0 = strtoll(rest, NULL, 10);
    return CMD_WAIT;
  }

  if (!strcmp(word, "RX")) {
    char *hex = rest + strspn(rest, " ");
    char *tail = hex + strcspn(hex, " ");
    *arg2 = -1;
    if (*tail) {
      *tail++ = '\0';
      sscanf(tail, "%lld %lld", arg1, arg2);
    }
    rx_length = parse_frame(hex);
    *arg0 = rx_length;
    return CMD_RX;
  }

  if (!strcmp(word, "APBW")) {
    unsigned long long addr = 0, data = 0, strobe = 0xF;
    sscanf(rest, "%llx %llx %llx", &addr, &data, &strobe);
    *arg0 = (long long)addr;
    *arg1 = (long long)data;
    *arg2 = (long long)strobe;
    return CMD_APBW;
  }

  if (!strcmp(word, "APBR")) {
    unsigned long long addr = 0;
    sscanf(rest, "%llx", &addr);
    *arg0 = (long long)addr;
    return CMD_APBR;
  }

  if (!strcmp(word, "RESET")) {
    char which[16] = "";
    *arg2 = -1;
    sscanf(rest, "%15s %lld %lld", which, arg1, arg2);
    *arg0 = !strcmp(which, "core") ? 1 : !strcmp(which, "mac") ? 2 : 3;
    return CMD_RESET;
  }

  if (!strcmp(word, "TREADY")) {
    char mode[16] = "";
    *arg2 = -1;
    sscanf(rest, "%15s %lld %lld", mode, arg1, arg2);
    *arg0 = !strcmp(mode, "random") ? 1 : !strcmp(mode, "stall") ? 2 : 0;
    return CMD_TREADY;
  }

  if (!strcmp(word, "PPSIN")) {
    *arg0 = strtoll(rest, NULL, 10);
    return CMD_PPSIN;
  }

  if (!strcmp(word, "DONE")) {
    char verdict[16] = "";
    int skip = 0;
    sscanf(rest, "%15s %n", verdict, &skip);
    snprintf(done_text, sizeof done_text, "%s", rest + skip);
    *arg0 = !strcmp(verdict, "pass");
    return CMD_DONE;
  }

  snprintf(done_text, sizeof done_text, "unknown message from peer: %.200s", line);
  return CMD_ERROR;
}

int bpdc_bridge_rx_byte(int index) {
  return (index >= 0 && index < rx_length) ? rx_frame[index] : 0;
}

const char *bpdc_bridge_done_text(void) { return done_text; }

/* ----------------------------------------------------------------------------
 * Messages to the peer
 * ------------------------------------------------------------------------- */

void bpdc_bridge_tx_byte(int value) {
  if (tx_length < FRAME_MAX) tx_frame[tx_length++] = (uint8_t)value;
}

void bpdc_bridge_tx_end(long long cycle, long long time_ps, int aborted,
                        long long last_cycle, long long shown_cycle) {
  static const char digits[] = "0123456789abcdef";
  char head[64];
  int i;

  for (i = 0; i < tx_length; i++) {
    tx_hex[2 * i] = digits[tx_frame[i] >> 4];
    tx_hex[2 * i + 1] = digits[tx_frame[i] & 15];
  }
  tx_hex[2 * tx_length] = '\0';

  if (!aborted) pcap_write((uint64_t)time_ps, tx_frame, tx_length);

  if (to_peer) {
    snprintf(head, sizeof head, "TX %lld ", cycle);
    fputs(head, to_peer);
    fputs(tx_length ? tx_hex : "-", to_peer);
    fprintf(to_peer, " %d %lld %lld\n", aborted, last_cycle, shown_cycle);
    fflush(to_peer);
  }
  tx_length = 0;
}

void bpdc_bridge_send_now(long long cycle) {
  char text[64];
  snprintf(text, sizeof text, "NOW %lld", cycle);
  send_line(text);
}

void bpdc_bridge_send_apbr(int addr, int data, int err, long long cycle) {
  char text[96];
  snprintf(text, sizeof text, "APBR %x %x %d %lld", addr & 0xFFFF, (unsigned)data, err, cycle);
  send_line(text);
}

void bpdc_bridge_send_apbw(int addr, int err, long long cycle) {
  char text[96];
  snprintf(text, sizeof text, "APBW %x %d %lld", addr & 0xFFFF, err, cycle);
  send_line(text);
}

void bpdc_bridge_send_irq(int level, long long cycle) {
  char text[64];
  snprintf(text, sizeof text, "IRQ %d %lld", level, cycle);
  send_line(text);
}

void bpdc_bridge_send_pps(long long cycle) {
  char text[64];
  snprintf(text, sizeof text, "PPS %lld", cycle);
  send_line(text);
}

void bpdc_bridge_send_rx_end(long long cycle, int cut) {
  char text[64];
  snprintf(text, sizeof text, "RXEND %lld %d", cycle, cut);
  send_line(text);
}

#ifdef __cplusplus
}
#endif
