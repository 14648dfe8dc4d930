#include <string.h>

#include "sptr_oe_model.h"

#define ETH_BYTES 14
#define IP_BYTES 20
#define TCP_BYTES 20

/* BYTE ORDER */

static void put16(uint8_t *at, uint32_t value)
{
    at[0] = (uint8_t)(value >> 8);
    at[1] = (uint8_t)value;
}

static void put32(uint8_t *at, uint32_t value)
{
    put16(at, value >> 16);
    put16(at + 2, value);
}

static void put48(uint8_t *at, uint64_t value)
{
    put16(at, (uint32_t)(value >> 32));
    put32(at + 2, (uint32_t)value);
}

static uint32_t get16(const uint8_t *at) { return ((uint32_t)at[0] << 8) | at[1]; }

static uint32_t get32(const uint8_t *at) { return (get16(at) << 16) | get16(at + 2); }

static uint64_t get48(const uint8_t *at) { return ((uint64_t)get16(at) << 32) | get32(at + 2); }

/* CHECKSUMS */

uint32_t sptr_oe_p_sum(const uint8_t *data, int length, uint32_t sum)
{
    uint64_t wide = sum;
    int i;

    for (i = 0; i + 1 < length; i += 2)
        wide += get16(data + i);
    if (length & 1)
        wide += (uint32_t)data[length - 1] << 8;
    while (wide >> 32)
        wide = (wide & 0xFFFFFFFFu) + (wide >> 32);
    return (uint32_t)wide;
}

uint16_t sptr_oe_p_fold(uint32_t sum)
{
    while (sum >> 16)
        sum = (sum & 0xFFFF) + (sum >> 16);
    return (uint16_t)sum;
}

uint16_t sptr_oe_p_ip_checksum(const uint8_t *ip_header)
{
    uint32_t sum = sptr_oe_p_sum(ip_header, 10, 0);

    sum = sptr_oe_p_sum(ip_header + 12, IP_BYTES - 12, sum);
    return (uint16_t)~sptr_oe_p_fold(sum);
}

static uint32_t pseudo_sum(uint32_t src_ip, uint32_t dst_ip, int length)
{
    uint8_t pseudo[12];

    put32(pseudo, src_ip);
    put32(pseudo + 4, dst_ip);
    pseudo[8] = 0;
    pseudo[9] = 6;
    put16(pseudo + 10, (uint32_t)length);
    return sptr_oe_p_sum(pseudo, 12, 0);
}

uint16_t sptr_oe_p_tcp_checksum(uint32_t src_ip, uint32_t dst_ip, const uint8_t *segment,
                                int length)
{
    uint32_t sum = pseudo_sum(src_ip, dst_ip, length);

    sum = sptr_oe_p_sum(segment, length < 16 ? length : 16, sum);
    if (length > 18)
        sum = sptr_oe_p_sum(segment + 18, length - 18, sum);
    return (uint16_t)~sptr_oe_p_fold(sum);
}

/* ENCODE */

int sptr_oe_p_encode(sptr_oe_hdr_t *hdr, const uint8_t *payload, int length, uint8_t *frame)
{
    int options = hdr->mss >= 0 ? 4 : 0;
    int tcp_length = TCP_BYTES + options + length;
    uint8_t *ip = frame + ETH_BYTES;
    uint8_t *tcp = ip + IP_BYTES;

    put48(frame, hdr->dst_mac);
    put48(frame + 6, hdr->src_mac);
    put16(frame + 12, hdr->ethertype);

    hdr->ip_total = (uint16_t)(IP_BYTES + tcp_length);
    ip[0] = 0x45;
    ip[1] = hdr->tos;
    put16(ip + 2, hdr->ip_total);
    put16(ip + 4, hdr->ip_id);
    put16(ip + 6, hdr->ip_frag);
    ip[8] = hdr->ttl;
    ip[9] = hdr->protocol;
    put16(ip + 10, 0);
    put32(ip + 12, hdr->src_ip);
    put32(ip + 16, hdr->dst_ip);
    hdr->ip_checksum = sptr_oe_p_ip_checksum(ip);
    put16(ip + 10, hdr->ip_checksum);

    hdr->data_offset = (uint8_t)((TCP_BYTES + options) / 4);
    put16(tcp, hdr->src_port);
    put16(tcp + 2, hdr->dst_port);
    put32(tcp + 4, hdr->seq);
    put32(tcp + 8, hdr->ack);
    tcp[12] = (uint8_t)(hdr->data_offset << 4);
    tcp[13] = hdr->flags;
    put16(tcp + 14, hdr->window);
    put16(tcp + 16, 0);
    put16(tcp + 18, hdr->urgent);
    if (options) {
        tcp[20] = 2;
        tcp[21] = 4;
        put16(tcp + 22, (uint32_t)hdr->mss);
    }
    if (length > 0)
        memcpy(tcp + TCP_BYTES + options, payload, (size_t)length);
    hdr->tcp_checksum = sptr_oe_p_tcp_checksum(hdr->src_ip, hdr->dst_ip, tcp, tcp_length);
    put16(tcp + 16, hdr->tcp_checksum);
    return ETH_BYTES + IP_BYTES + tcp_length;
}

/* DECODE */

/* Options are skipped except MSS; a malformed list ends the walk without failing the frame. */
static int find_mss(const uint8_t *options, int length)
{
    int at = 0;

    while (at < length) {
        int kind = options[at];
        int size;

        if (kind == 0)
            break;
        if (kind == 1) {
            at++;
            continue;
        }
        if (at + 1 >= length)
            break;
        size = options[at + 1];
        if (size < 2 || at + size > length)
            break;
        if (kind == 2 && size == 4)
            return (int)get16(options + at + 2);
        at += size;
    }
    return -1;
}

int sptr_oe_p_decode(const uint8_t *frame, int length, sptr_oe_hdr_t *hdr, int *payload_offset,
                     int *payload_length)
{
    const uint8_t *ip = frame + ETH_BYTES;
    const uint8_t *tcp = ip + IP_BYTES;
    int tcp_length, header;

    memset(hdr, 0, sizeof(*hdr));
    hdr->mss = -1;
    *payload_offset = 0;
    *payload_length = 0;

    if (length < ETH_BYTES)
        return SPTR_OE_P_ETHERTYPE;
    hdr->dst_mac = get48(frame);
    hdr->src_mac = get48(frame + 6);
    hdr->ethertype = (uint16_t)get16(frame + 12);
    if (hdr->ethertype != 0x0800)
        return SPTR_OE_P_ETHERTYPE;

    if (length < ETH_BYTES + IP_BYTES)
        return SPTR_OE_P_IP_HEADER;
    hdr->tos = ip[1];
    hdr->ip_total = (uint16_t)get16(ip + 2);
    hdr->ip_id = (uint16_t)get16(ip + 4);
    hdr->ip_frag = (uint16_t)get16(ip + 6);
    hdr->ttl = ip[8];
    hdr->protocol = ip[9];
    hdr->ip_checksum = (uint16_t)get16(ip + 10);
    hdr->src_ip = get32(ip + 12);
    hdr->dst_ip = get32(ip + 16);
    if (ip[0] != 0x45 || hdr->ip_total < IP_BYTES || hdr->ip_total > length - ETH_BYTES ||
        (hdr->ip_frag & 0x3FFF) != 0)
        return SPTR_OE_P_IP_HEADER;
    if (sptr_oe_p_fold(sptr_oe_p_sum(ip, IP_BYTES, 0)) != 0xFFFF)
        return SPTR_OE_P_IP_CHECKSUM;
    if (hdr->protocol != 6)
        return SPTR_OE_P_PROTOCOL;

    tcp_length = hdr->ip_total - IP_BYTES;
    if (tcp_length < TCP_BYTES)
        return SPTR_OE_P_TCP_HEADER;
    hdr->src_port = (uint16_t)get16(tcp);
    hdr->dst_port = (uint16_t)get16(tcp + 2);
    hdr->seq = get32(tcp + 4);
    hdr->ack = get32(tcp + 8);
    hdr->data_offset = tcp[12] >> 4;
    hdr->flags = tcp[13];
    hdr->window = (uint16_t)get16(tcp + 14);
    hdr->tcp_checksum = (uint16_t)get16(tcp + 16);
    hdr->urgent = (uint16_t)get16(tcp + 18);
    header = hdr->data_offset * 4;
    if (hdr->data_offset < 5 || header > tcp_length)
        return SPTR_OE_P_TCP_HEADER;
    if (sptr_oe_p_fold(sptr_oe_p_sum(tcp, tcp_length, pseudo_sum(hdr->src_ip, hdr->dst_ip,
                                                                  tcp_length))) != 0xFFFF)
        return SPTR_OE_P_TCP_CHECKSUM;
    hdr->mss = find_mss(tcp + TCP_BYTES, header - TCP_BYTES);
    *payload_offset = ETH_BYTES + IP_BYTES + header;
    *payload_length = tcp_length - header;
    return SPTR_OE_P_OK;
}

/* FLAT FORM */

static void to_flat(const sptr_oe_hdr_t *hdr, uint64_t *fields)
{
    fields[SPTR_OE_F_DST_MAC] = hdr->dst_mac;
    fields[SPTR_OE_F_SRC_MAC] = hdr->src_mac;
    fields[SPTR_OE_F_ETHERTYPE] = hdr->ethertype;
    fields[SPTR_OE_F_TOS] = hdr->tos;
    fields[SPTR_OE_F_IP_TOTAL] = hdr->ip_total;
    fields[SPTR_OE_F_IP_ID] = hdr->ip_id;
    fields[SPTR_OE_F_IP_FRAG] = hdr->ip_frag;
    fields[SPTR_OE_F_TTL] = hdr->ttl;
    fields[SPTR_OE_F_PROTOCOL] = hdr->protocol;
    fields[SPTR_OE_F_IP_CHECKSUM] = hdr->ip_checksum;
    fields[SPTR_OE_F_SRC_IP] = hdr->src_ip;
    fields[SPTR_OE_F_DST_IP] = hdr->dst_ip;
    fields[SPTR_OE_F_SRC_PORT] = hdr->src_port;
    fields[SPTR_OE_F_DST_PORT] = hdr->dst_port;
    fields[SPTR_OE_F_SEQ] = hdr->seq;
    fields[SPTR_OE_F_ACK] = hdr->ack;
    fields[SPTR_OE_F_DATA_OFFSET] = hdr->data_offset;
    fields[SPTR_OE_F_FLAGS] = hdr->flags;
    fields[SPTR_OE_F_WINDOW] = hdr->window;
    fields[SPTR_OE_F_TCP_CHECKSUM] = hdr->tcp_checksum;
    fields[SPTR_OE_F_URGENT] = hdr->urgent;
    fields[SPTR_OE_F_MSS] = (uint64_t)(int64_t)hdr->mss;
}

static void from_flat(const uint64_t *fields, sptr_oe_hdr_t *hdr)
{
    memset(hdr, 0, sizeof(*hdr));
    hdr->dst_mac = fields[SPTR_OE_F_DST_MAC] & 0xFFFFFFFFFFFFull;
    hdr->src_mac = fields[SPTR_OE_F_SRC_MAC] & 0xFFFFFFFFFFFFull;
    hdr->ethertype = (uint16_t)fields[SPTR_OE_F_ETHERTYPE];
    hdr->tos = (uint8_t)fields[SPTR_OE_F_TOS];
    hdr->ip_id = (uint16_t)fields[SPTR_OE_F_IP_ID];
    hdr->ip_frag = (uint16_t)fields[SPTR_OE_F_IP_FRAG];
    hdr->ttl = (uint8_t)fields[SPTR_OE_F_TTL];
    hdr->protocol = (uint8_t)fields[SPTR_OE_F_PROTOCOL];
    hdr->src_ip = (uint32_t)fields[SPTR_OE_F_SRC_IP];
    hdr->dst_ip = (uint32_t)fields[SPTR_OE_F_DST_IP];
    hdr->src_port = (uint16_t)fields[SPTR_OE_F_SRC_PORT];
    hdr->dst_port = (uint16_t)fields[SPTR_OE_F_DST_PORT];
    hdr->seq = (uint32_t)fields[SPTR_OE_F_SEQ];
    hdr->ack = (uint32_t)fields[SPTR_OE_F_ACK];
    hdr->flags = (uint8_t)fields[SPTR_OE_F_FLAGS];
    hdr->window = (uint16_t)fields[SPTR_OE_F_WINDOW];
    hdr->urgent = (uint16_t)fields[SPTR_OE_F_URGENT];
    hdr->mss = (int)(int64_t)fields[SPTR_OE_F_MSS];
}

int sptr_oe_p_encode_flat(uint64_t *fields, const uint8_t *payload, int length, uint8_t *frame)
{
    sptr_oe_hdr_t hdr;
    int frame_length;

    from_flat(fields, &hdr);
    frame_length = sptr_oe_p_encode(&hdr, payload, length, frame);
    to_flat(&hdr, fields);
    fields[SPTR_OE_F_PAYLOAD_OFFSET] = (uint64_t)(frame_length - length);
    fields[SPTR_OE_F_PAYLOAD_LENGTH] = (uint64_t)length;
    return frame_length;
}

int sptr_oe_p_decode_flat(const uint8_t *frame, int length, uint64_t *fields)
{
    sptr_oe_hdr_t hdr;
    int offset, payload;
    int result = sptr_oe_p_decode(frame, length, &hdr, &offset, &payload);

    to_flat(&hdr, fields);
    fields[SPTR_OE_F_PAYLOAD_OFFSET] = (uint64_t)offset;
    fields[SPTR_OE_F_PAYLOAD_LENGTH] = (uint64_t)payload;
    return result;
}

/* BEATS */

uint64_t sptr_oe_p_beat(const uint8_t *bytes, int length, int index, int *keep, int *last)
{
    uint64_t data = 0;
    int i, base = index * 8;

    *keep = 0;
    for (i = 0; i < 8 && base + i < length; i++) {
        data |= (uint64_t)bytes[base + i] << (8 * i);
        *keep |= 1 << i;
    }
    *last = base + 8 >= length;
    return data;
}
