/* ============================================================================
 * ppr_bitbang.c : remote_bitbang socket for an external JTAG host
 * ========================================================================== */
#include <arpa/inet.h>
#include <errno.h>
#include <netinet/in.h>
#include <netinet/tcp.h>
#include <poll.h>
#include <stdio.h>
#include <string.h>
#include <sys/socket.h>
#include <unistd.h>

#ifdef __cplusplus
extern "C" {
#endif

static int listen_fd = -1;
static int conn_fd = -1;
static unsigned char rx_buf[4096];
static int rx_head;
static int rx_tail;

/* Listens on 127.0.0.1 at a port the system picks and writes the port to
 * port_file. Returns the port, or -1. */
int ppr_bitbang_open(const char *port_file)
{
    struct sockaddr_in addr;
    socklen_t len = sizeof(addr);
    FILE *file;

    listen_fd = socket(AF_INET, SOCK_STREAM, 0);
    if (listen_fd < 0)
        return -1;
    memset(&addr, 0, sizeof(addr));
    addr.sin_family = AF_INET;
    addr.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
    addr.sin_port = 0;
    if (bind(listen_fd, (struct sockaddr *)&addr, sizeof(addr)) < 0 ||
        listen(listen_fd, 1) < 0 ||
        getsockname(listen_fd, (struct sockaddr *)&addr, &len) < 0) {
        close(listen_fd);
        listen_fd = -1;
        return -1;
    }

    /* Written under a temporary name, so the runner never reads half a line */
    {
        char temp[1024];
        snprintf(temp, sizeof(temp), "%s.tmp", port_file);
        file = fopen(temp, "w");
        if (file == NULL)
            return -1;
        fprintf(file, "%d\n", ntohs(addr.sin_port));
        fclose(file);
        if (rename(temp, port_file) != 0)
            return -1;
    }
    return ntohs(addr.sin_port);
}

/* Waits up to timeout_ms for the host. Returns 0, or -1 on time-out. */
int ppr_bitbang_accept(int timeout_ms)
{
    struct pollfd pfd = { listen_fd, POLLIN, 0 };
    int one = 1;

    if (listen_fd < 0 || poll(&pfd, 1, timeout_ms) <= 0)
        return -1;
    conn_fd = accept(listen_fd, NULL, NULL);
    if (conn_fd < 0)
        return -1;
    setsockopt(conn_fd, IPPROTO_TCP, TCP_NODELAY, &one, sizeof(one));
    rx_head = rx_tail = 0;
    return 0;
}

/* Next command byte; -1 on time-out, -2 when the host has closed */
int ppr_bitbang_recv(int timeout_ms)
{
    if (rx_head == rx_tail) {
        struct pollfd pfd = { conn_fd, POLLIN, 0 };
        ssize_t count;
        int ready = poll(&pfd, 1, timeout_ms);
        if (ready == 0)
            return -1;
        if (ready < 0)
            return -2;
        count = read(conn_fd, rx_buf, sizeof(rx_buf));
        if (count <= 0)
            return -2;
        rx_head = 0;
        rx_tail = (int)count;
    }
    return rx_buf[rx_head++];
}

int ppr_bitbang_send(int value)
{
    unsigned char byte = (unsigned char)value;
    return write(conn_fd, &byte, 1) == 1 ? 0 : -1;
}

void ppr_bitbang_close(void)
{
    if (conn_fd >= 0)
        close(conn_fd);
    if (listen_fd >= 0)
        close(listen_fd);
    conn_fd = listen_fd = -1;
}

#ifdef __cplusplus
}
#endif
