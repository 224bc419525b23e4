// OpenOCD remote_bitbang server on 127.0.0.1 for the testbench TAP pins.
#include <arpa/inet.h>
#include <errno.h>
#include <netinet/in.h>
#include <netinet/tcp.h>
#include <stdio.h>
#include <string.h>
#include <sys/socket.h>
#include <unistd.h>

// Verilator builds this file with the C++ compiler
#ifdef __cplusplus
extern "C" {
#endif

static int listen_fd = -1;
static int client_fd = -1;
static char rx_buf[4096];
static int rx_len = 0;
static int rx_pos = 0;

// Bind an ephemeral port, write its number to port_file, and wait for one client.
int amb_bitbang_open(const char *port_file) {
  struct sockaddr_in addr;
  socklen_t len = sizeof(addr);
  int one = 1;
  FILE *file;

  listen_fd = socket(AF_INET, SOCK_STREAM, 0);
  if (listen_fd < 0) return -1;
  setsockopt(listen_fd, SOL_SOCKET, SO_REUSEADDR, &one, sizeof(one));
  memset(&addr, 0, sizeof(addr));
  addr.sin_family = AF_INET;
  addr.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
  addr.sin_port = 0;
  if (bind(listen_fd, (struct sockaddr *)&addr, sizeof(addr)) < 0) return -2;
  if (listen(listen_fd, 1) < 0) return -3;
  if (getsockname(listen_fd, (struct sockaddr *)&addr, &len) < 0) return -4;

  // Write then rename, so the runner never reads a partial number
  {
    char tmp[4096];
    snprintf(tmp, sizeof(tmp), "%s.tmp", port_file);
    file = fopen(tmp, "w");
    if (!file) return -5;
    fprintf(file, "%d\n", ntohs(addr.sin_port));
    fclose(file);
    if (rename(tmp, port_file) < 0) return -6;
  }

  client_fd = accept(listen_fd, NULL, NULL);
  if (client_fd < 0) return -7;
  setsockopt(client_fd, IPPROTO_TCP, TCP_NODELAY, &one, sizeof(one));
  return ntohs(addr.sin_port);
}

static int next_char(void) {
  if (rx_pos >= rx_len) {
    ssize_t got;
    do {
      got = recv(client_fd, rx_buf, sizeof(rx_buf), 0);
    } while (got < 0 && errno == EINTR);
    if (got <= 0) return -1;
    rx_len = (int)got;
    rx_pos = 0;
  }
  return (unsigned char)rx_buf[rx_pos++];
}

// Next command that changes a pin. Returns 0..7 for a write of {tck, tms, tdi}, 8..11 for a
// reset with {trst, srst} asserted bits, or -1 when the client quit or closed.
// Reads ('R') are answered here with the tdo value the caller passes in.
int amb_bitbang_next(int tdo) {
  for (;;) {
    int c = next_char();
    if (c < 0 || c == 'Q') return -1;
    if (c >= '0' && c <= '7') return c - '0';
    if (c >= 'r' && c <= 'u') return 8 + (c - 'r');
    if (c == 'R') {
      char reply = tdo ? '1' : '0';
      if (send(client_fd, &reply, 1, 0) != 1) return -1;
    }
    // Blink and any other command change no pin
  }
}

void amb_bitbang_close(void) {
  if (client_fd >= 0) close(client_fd);
  if (listen_fd >= 0) close(listen_fd);
  client_fd = -1;
  listen_fd = -1;
}

#ifdef __cplusplus
}
#endif
